// Unit bench of dra_debt_bounds: narrowing, the bounds after a report (the
// crossed one at the limit, the other unknown until an anchor), rescale at an
// apply (floor, ceil, clamp, an unknown bound to the limit), the wait for the
// start of service and device reset, against the specification's bound
// arithmetic; settings come from a model of the configuration registers, so
// the inputs stay consistent.
module tb_dra_debt_bounds #(
    parameter int DEBT_W = 7
);
  localparam int CYCLES = 40000;
  localparam int WATCHDOG = 80000;
  // The markers of an unknown bound: the two ends of the DEBT_W range.
  localparam int LO_UNKNOWN = -(1 << (DEBT_W - 1));
  localparam int HI_UNKNOWN = (1 << (DEBT_W - 1)) - 1;

  logic              clk;
  logic              rst_n;
  logic              tracking;
  logic              dev_reset;
  logic              tick;
  logic              cmd_ref;
  logic              cmd_act;
  logic              cfg_apply;
  logic              new_valid;
  logic [       1:0] new_shift;
  logic [DEBT_W-1:0] new_d_hi;
  logic [DEBT_W-1:0] new_d_lo;
  logic [       1:0] cur_shift;
  logic [DEBT_W-1:0] cur_lim_hi;
  logic [DEBT_W-1:0] cur_lim_lo;
  wire  [DEBT_W-1:0] debt_lo;
  wire  [DEBT_W-1:0] debt_hi;
  wire               debt_exact;
  wire               waiting;
  wire  [DEBT_W-1:0] lo_raw;
  wire  [DEBT_W-1:0] hi_raw;
  wire               overdue_evt;
  wire               excess_evt;

  dra_debt_bounds #(
      .DEBT_W(DEBT_W)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .tracking   (tracking),
      .dev_reset  (dev_reset),
      .tick       (tick),
      .cmd_ref    (cmd_ref),
      .cmd_act    (cmd_act),
      .cfg_apply  (cfg_apply),
      .new_valid  (new_valid),
      .new_shift  (new_shift),
      .new_d_hi   (new_d_hi),
      .new_d_lo   (new_d_lo),
      .cur_shift  (cur_shift),
      .cur_lim_hi (cur_lim_hi),
      .cur_lim_lo (cur_lim_lo),
      .debt_lo    (debt_lo),
      .debt_hi    (debt_hi),
      .debt_exact (debt_exact),
      .waiting    (waiting),
      .lo_raw     (lo_raw),
      .hi_raw     (hi_raw),
      .overdue_evt(overdue_evt),
      .excess_evt (excess_evt)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    #(10 * WATCHDOG);
    $display("TEST FAILED: tb_dra_debt_bounds watchdog after %0d cycles", WATCHDOG);
    $fatal(1, "watchdog");
  end

  // Model of the bounds.
  int          m_lo;
  int          m_hi;
  bit          m_exact;
  bit          m_waiting;
  bit          m_known;
  // Settings in force and on the pins (figures as integers).
  int          c_shift;
  int          c_lim_hi;
  int          c_lim_lo;
  int          p_shift;
  int          p_post;
  int          p_pull;
  bit          p_valid;
  int          cycle;
  int unsigned n_fails;
  int unsigned n_checks           [string];
  int unsigned n_overdue;
  int unsigned n_excess;
  int unsigned n_narrow_lo;
  int unsigned n_narrow_hi;
  int unsigned n_starts;
  int unsigned n_rescale_clamp;
  int unsigned n_rescale          [3]      [3];
  int unsigned n_lo_unknown;
  int unsigned n_hi_unknown;
  int unsigned n_tick_lo_unknown;
  int unsigned n_ref_hi_unknown;
  int unsigned n_apply_lo_unknown;
  int unsigned n_apply_hi_unknown;
  // Events the design raised in a directed stretch, counted on its outputs.
  int unsigned seg_overdue;
  int unsigned seg_excess;

  function automatic void check(string name, logic [63:0] got, logic [63:0] exp);
    if (!n_checks.exists(name)) n_checks[name] = 0;
    n_checks[name]++;
    if (got !== exp) begin
      n_fails++;
      if (n_fails <= 20)
        $display("[%0d] MISMATCH %s: expected 0x%0h got 0x%0h", cycle, name, exp, got);
    end
  endfunction

  function automatic logic [63:0] wbits(int value);
    return 64'(longint'(value)) & ((64'(1) << DEBT_W) - 64'(1));
  endfunction

  function automatic int floor_div(int value, int divisor);
    int q = value / divisor;
    if (value % divisor != 0 && value < 0) q--;
    return q;
  endfunction

  function automatic int max_int(int a, int b);
    return a > b ? a : b;
  endfunction

  function automatic int min_int(int a, int b);
    return a < b ? a : b;
  endfunction

  // The setting on the configuration pins for the next cycles.
  task automatic pick_setting(bit valid);
    p_shift = $urandom_range(2, 0);
    p_post  = $urandom_range(8, 0);
    p_pull  = $urandom_range(8, 0);
    if ($urandom_range(9, 0) == 0) p_post = 0;
    if ($urandom_range(9, 0) == 0) p_pull = 0;
    p_valid = valid;
  endtask

  task automatic drive_settings();
    new_valid  = p_valid;
    new_shift  = 2'(p_shift);
    new_d_hi   = DEBT_W'(p_post << p_shift);
    new_d_lo   = DEBT_W'(-(p_pull << p_shift));
    cur_shift  = 2'(c_shift);
    cur_lim_hi = DEBT_W'(c_lim_hi);
    cur_lim_lo = DEBT_W'(c_lim_lo);
  endtask

  // One cycle: kind 0 none, 1 REFRESH, 2 ACTIVATE; a tick only where the
  // timer could give one (tracked, out of device reset, in service).
  task automatic one_cycle(bit rst, bit dev, bit apply, int kind, bit tick_in);
    int lo_r;
    int hi_r;
    bit start;
    bit od;
    bit ex;
    int lo_j;
    int hi_j;
    int cl;
    int ch;
    int nlo;
    int nhi;
    bit ntrack;
    bit nwait;
    int delta;
    bit lo_unk;
    bit hi_unk;
    rst_n = rst;
    dev_reset = dev;
    cfg_apply = apply;
    cmd_ref = !dev && kind == 1;
    cmd_act = !dev && kind == 2;
    tick = tick_in && tracking && !dev && !m_waiting;
    drive_settings();
    #3;
    if ($test$plusargs("trace"))
      $display(
          "[%0d] rst %b dev %b apply %b trk %b tick %b ref %b act %b nv %b nsh %0d nhi %0d nlo %0d csh %0d clh %0d cll %0d | lo %0d hi %0d wait %b lo_raw %0d hi_raw %0d | model lo %0d hi %0d wait %b",
          cycle,
          rst_n,
          dev_reset,
          cfg_apply,
          tracking,
          tick,
          cmd_ref,
          cmd_act,
          new_valid,
          new_shift,
          $signed(
              new_d_hi
          ),
          $signed(
              new_d_lo
          ),
          cur_shift,
          $signed(
              cur_lim_hi
          ),
          $signed(
              cur_lim_lo
          ),
          $signed(
              debt_lo
          ),
          $signed(
              debt_hi
          ),
          waiting,
          $signed(
              lo_raw
          ),
          $signed(
              hi_raw
          ),
          m_lo,
          m_hi,
          m_waiting
      );
    start = tracking && m_waiting && (cmd_ref || cmd_act);
    delta = int'(tick) - int'(cmd_ref);
    lo_unk = m_lo == LO_UNKNOWN;
    hi_unk = m_hi == HI_UNKNOWN;
    // An unknown bound keeps its marker; its class is not judged.
    lo_r = !tracking ? 0 : lo_unk ? LO_UNKNOWN : m_lo + delta;
    hi_r = !tracking ? 0 : hi_unk ? HI_UNKNOWN : m_hi + delta + int'(start);
    od = tracking && !lo_unk && lo_r > c_lim_hi;
    ex = tracking && cmd_ref && !hi_unk && hi_r < c_lim_lo;
    // After a report: the crossed bound at the limit, the other unknown.
    if (od) begin
      lo_j = c_lim_hi;
      hi_j = HI_UNKNOWN;
    end else if (ex) begin
      lo_j = LO_UNKNOWN;
      hi_j = c_lim_lo;
    end else begin
      lo_j = lo_unk ? LO_UNKNOWN : max_int(lo_r, c_lim_lo);
      hi_j = hi_unk ? HI_UNKNOWN : min_int(hi_r, c_lim_hi);
    end
    if (start) begin
      cl = lo_j;
      ch = min_int(hi_j, c_lim_hi - 1);
    end else begin
      cl = lo_j == LO_UNKNOWN ? LO_UNKNOWN : lo_j - 1;
      ch = hi_j;
    end
    if (m_known) begin
      check("lo_raw", 64'(lo_raw), wbits(lo_r));
      check("hi_raw", 64'(hi_raw), wbits(hi_r));
      check("overdue_evt", 64'(overdue_evt), 64'(od));
      check("excess_evt", 64'(excess_evt), 64'(ex));
      check("debt_lo", 64'(debt_lo), wbits(m_lo));
      check("debt_hi", 64'(debt_hi), wbits(m_hi));
      check("debt_exact", 64'(debt_exact), 64'(m_exact));
      check("waiting", 64'(waiting), 64'(m_waiting));
      if (rst) begin
        if (od) n_overdue++;
        if (ex) n_excess++;
        if (!od && !ex && tracking && !lo_unk && lo_r < c_lim_lo) n_narrow_lo++;
        if (!od && !ex && tracking && !hi_unk && hi_r > c_lim_hi) n_narrow_hi++;
        if (start) n_starts++;
        if (tracking && lo_unk) n_lo_unknown++;
        if (tracking && hi_unk) n_hi_unknown++;
        if (lo_unk && tick && !cmd_ref) n_tick_lo_unknown++;
        if (hi_unk && cmd_ref && !tick) n_ref_hi_unknown++;
      end
      if (overdue_evt === 1'b1) seg_overdue++;
      if (excess_evt === 1'b1) seg_excess++;
    end
    @(posedge clk);
    nwait  = dev ? 1'b1 : (cmd_ref || cmd_act) ? 1'b0 : m_waiting;
    ntrack = apply ? p_valid : tracking;
    if (!rst) begin
      nlo = 0;
      nhi = 0;
      nwait = 0;
      ntrack = 0;
      m_known = 1;
    end else if (dev) begin
      nlo = 0;
      nhi = 0;
    end else if (apply) begin
      if (!p_valid || nwait) begin
        nlo = 0;
        nhi = 0;
      end else if (!tracking) begin
        nlo = -(p_pull << p_shift);
        nhi = p_post << p_shift;
      end else begin
        int s = p_shift - c_shift;
        int ls;
        int hs;
        if (s >= 0) begin
          ls = cl * (1 << s);
          hs = ch * (1 << s);
        end else begin
          ls = floor_div(cl, 1 << -s);
          hs = -floor_div(-ch, 1 << -s);
        end
        nlo = min_int(max_int(ls, -(p_pull << p_shift)), p_post << p_shift);
        nhi = min_int(max_int(hs, -(p_pull << p_shift)), p_post << p_shift);
        n_rescale[c_shift][p_shift]++;
        // An unknown bound becomes the new setting's limit.
        if (cl == LO_UNKNOWN) begin
          nlo = -(p_pull << p_shift);
          ls  = nlo;
          n_apply_lo_unknown++;
        end
        if (ch == HI_UNKNOWN) begin
          nhi = p_post << p_shift;
          hs  = nhi;
          n_apply_hi_unknown++;
        end
        if (nlo != ls || nhi != hs) n_rescale_clamp++;
      end
    end else if (start) begin
      nlo = cl;
      nhi = ch;
    end else if (tracking) begin
      nlo = lo_j;
      nhi = hi_j;
    end else begin
      nlo = 0;
      nhi = 0;
    end
    m_lo = nlo;
    m_hi = nhi;
    m_waiting = nwait;
    m_exact = ntrack && nlo != LO_UNKNOWN && nhi != HI_UNKNOWN && nlo == nhi;
    // The configuration registers, as dra_config loads them, change after the
    // edge like any register.
    #1;
    if (!rst) begin
      tracking = 0;
      c_shift  = 0;
      c_lim_hi = 0;
      c_lim_lo = 0;
    end else if (apply) begin
      tracking = p_valid;
      c_shift  = p_shift;
      c_lim_hi = (p_post << p_shift) + 1;
      c_lim_lo = -(p_pull << p_shift);
    end
    cycle++;
  endtask

  initial begin
    int unsigned seed;
    string       missing;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    m_known = 0;
    m_lo = 0;
    m_hi = 0;
    m_exact = 0;
    m_waiting = 0;
    cycle = 0;
    n_fails = 0;
    n_overdue = 0;
    n_excess = 0;
    n_narrow_lo = 0;
    n_narrow_hi = 0;
    n_starts = 0;
    n_rescale_clamp = 0;
    foreach (n_rescale[i, j]) n_rescale[i][j] = 0;
    n_lo_unknown = 0;
    n_hi_unknown = 0;
    n_tick_lo_unknown = 0;
    n_ref_hi_unknown = 0;
    n_apply_lo_unknown = 0;
    n_apply_hi_unknown = 0;
    seg_overdue = 0;
    seg_excess = 0;
    tracking = 0;
    c_shift = 0;
    c_lim_hi = 0;
    c_lim_lo = 0;
    pick_setting(1);
    #1;
    repeat (2) one_cycle(0, 0, 0, 0, 0);
    // Directed: the worked example (1x, P = I = 2): late attach, apply, then
    // the specification's REFRESH pattern with a tick every four cycles.
    p_shift = 0;
    p_post  = 2;
    p_pull  = 2;
    p_valid = 1;
    one_cycle(1, 0, 1, 0, 0);
    for (int s = 1; s < 14; s++) begin
      bit is_ref;
      is_ref = s inside {2, 3, 4, 6, 7, 8, 10, 11};
      one_cycle(1, 0, 0, is_ref ? 1 : 0, s % 4 == 1);
    end
    // Device reset, a wait, the start of service by an ACTIVATE then by a REFRESH.
    repeat (2) one_cycle(1, 1, 0, 0, 0);
    repeat (5) one_cycle(1, 0, 0, 0, 0);
    one_cycle(1, 0, 0, 2, 0);
    repeat (6) one_cycle(1, 0, 0, 0, 1);
    one_cycle(1, 1, 0, 0, 0);
    one_cycle(1, 0, 0, 1, 0);
    repeat (3) one_cycle(1, 0, 0, 1, 1);
    // Recovery after an OVERDUE: from a device reset and an ACTIVATE, eight
    // ticks without a REFRESH (OVERDUE at ticks 4 to 8, hi unknown), then
    // REFRESHes every cycle with a tick every four: lo comes down to the
    // pull-in limit and no EXCESS is raised; an apply of the same setting makes
    // hi the limit again.
    one_cycle(1, 1, 0, 0, 0);
    repeat (3) one_cycle(1, 0, 0, 0, 0);
    one_cycle(1, 0, 0, 2, 0);
    seg_overdue = 0;
    seg_excess  = 0;
    for (int c = 0; c < 32; c++) one_cycle(1, 0, 0, 0, c % 4 == 0);
    check("OVERDUE at ticks 4 to 8", 64'(seg_overdue), 64'(5));
    check("hi unknown after the OVERDUEs", 64'(debt_hi), wbits(HI_UNKNOWN));
    for (int c = 0; c < 14; c++) one_cycle(1, 0, 0, 1, c % 4 == 0);
    check("no EXCESS paying back with hi unknown", 64'(seg_excess), 64'(0));
    check("lo at the pull-in limit after paying back", 64'(debt_lo), wbits(-2));
    one_cycle(1, 0, 1, 0, 0);
    check("hi the limit after the apply", 64'(debt_hi), wbits(2));
    // Recovery after an EXCESS: twelve REFRESHes from the start of service
    // (EXCESS, lo unknown), then ticks only: hi rises to the postponement limit
    // and no OVERDUE is raised; an apply makes lo the limit again.
    one_cycle(1, 1, 0, 0, 0);
    repeat (3) one_cycle(1, 0, 0, 0, 0);
    one_cycle(1, 0, 0, 2, 0);
    one_cycle(1, 0, 0, 0, 1);
    seg_overdue = 0;
    seg_excess  = 0;
    for (int c = 1; c <= 12; c++) one_cycle(1, 0, 0, 1, c % 4 == 0);
    check("EXCESS in the run of REFRESHes", 64'(seg_excess != 0), 64'(1));
    check("lo unknown after the EXCESS", 64'(debt_lo), wbits(LO_UNKNOWN));
    for (int c = 13; c <= 60; c++) one_cycle(1, 0, 0, 0, c % 4 == 0);
    check("no OVERDUE letting the credit run out with lo unknown", 64'(seg_overdue), 64'(0));
    check("hi at the postponement limit", 64'(debt_hi), wbits(3));
    one_cycle(1, 0, 1, 0, 0);
    check("lo the limit after the apply", 64'(debt_lo), wbits(-2));
    // Random: ticks, REFRESH and ACTIVATE, applies of valid and invalid settings,
    // device resets, block resets.
    for (int i = 0; i < CYCLES; i++) begin
      bit apply;
      int pick;
      int kind;
      apply = $urandom_range(60, 0) == 0;
      pick  = $urandom_range(99, 0);
      kind  = pick < 35 ? 1 : pick < 45 ? 2 : 0;
      if ($urandom_range(30, 0) == 0) pick_setting($urandom_range(7, 0) != 0);
      one_cycle($urandom_range(1500, 0) != 0, $urandom_range(200, 0) == 0, apply, kind,
                $urandom_range(3, 0) == 0);
    end
    $display(
        "tb_dra_debt_bounds: %0d cycles, %0d mismatches; OVERDUE %0d, EXCESS %0d, lo narrowed %0d, hi narrowed %0d, starts %0d, clamping rescales %0d; cycles lo unknown %0d, hi unknown %0d, ticks with lo unknown %0d, REFRESHes with hi unknown %0d, applies with lo unknown %0d, hi unknown %0d",
        cycle, n_fails, n_overdue, n_excess, n_narrow_lo, n_narrow_hi, n_starts, n_rescale_clamp,
        n_lo_unknown, n_hi_unknown, n_tick_lo_unknown, n_ref_hi_unknown, n_apply_lo_unknown,
        n_apply_hi_unknown);
    foreach (n_checks[name]) $display("  check %-12s evaluated %0d", name, n_checks[name]);
    missing = "";
    if (n_checks.num() != 18) missing = " a check never evaluated;";
    if (n_overdue == 0 || n_excess == 0 || n_narrow_lo == 0 || n_narrow_hi == 0 || n_starts == 0 ||
        n_rescale_clamp == 0)
      missing = {missing, " a case never reached;"};
    if (n_lo_unknown == 0 || n_hi_unknown == 0 || n_tick_lo_unknown == 0 || n_ref_hi_unknown == 0 ||
        n_apply_lo_unknown == 0 || n_apply_hi_unknown == 0)
      missing = {missing, " a case with a bound unknown never reached;"};
    foreach (n_rescale[i, j])
    if (n_rescale[i][j] == 0) missing = {missing, $sformatf(" rescale %0d->%0d never;", i, j)};
    if (n_fails != 0 || missing != "") begin
      $display("TEST FAILED: tb_dra_debt_bounds seed=%0d %0d mismatches%s", seed, n_fails, missing);
      $fatal(1, "tb_dra_debt_bounds");
    end
    $display("TEST PASSED: tb_dra_debt_bounds seed=%0d", seed);
    $finish;
  end
endmodule
