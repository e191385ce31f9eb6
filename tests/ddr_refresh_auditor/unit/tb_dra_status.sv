// Unit bench of dra_status: pulses, sticky flags, saturating counters, the
// first-error capture with its priority, clear_sticky in an event cycle, the
// worst debt and its rescale at an apply, the marker of an unknown bound in
// the capture and the worst debt, the time stamp, against a model of the
// specification's status rules.
module tb_dra_status #(
    parameter int BA_W   = 4,
    parameter int DEBT_W = 7,
    parameter int TS_W   = 16,
    parameter int CNT_W  = 16
);
  localparam int CYCLES = 40000;
  localparam int WATCHDOG = 80000;
  localparam int NONE = -(1 << (DEBT_W - 1));
  // The raw value of an unknown bound is its marker; the least one is NONE.
  localparam int LO_UNKNOWN = -(1 << (DEBT_W - 1));
  localparam int HI_UNKNOWN = (1 << (DEBT_W - 1)) - 1;
  localparam longint CNT_MAX = (longint'(1) << CNT_W) - 1;
  localparam longint TS_MOD = longint'(1) << TS_W;

  logic              clk;
  logic              rst_n;
  logic              clear_sticky;
  logic              cfg_apply;
  logic              tracking;
  logic [       1:0] cur_shift;
  logic [       1:0] new_shift;
  logic              cmd_ref;
  logic              overdue_evt;
  logic              excess_evt;
  logic              bank_open_evt;
  logic              config_evt;
  logic [  BA_W-1:0] open_bank;
  logic [DEBT_W-1:0] lo_raw;
  logic [DEBT_W-1:0] hi_raw;
  wire  [       3:0] err_pulse;
  wire  [       3:0] err_sticky;
  wire  [ CNT_W-1:0] overdue_count;
  wire  [ CNT_W-1:0] excess_count;
  wire  [ CNT_W-1:0] bank_open_count;
  wire  [ CNT_W-1:0] config_count;
  wire  [ CNT_W-1:0] refresh_count;
  wire  [DEBT_W-1:0] worst_debt;
  wire               first_err_valid;
  wire  [       1:0] first_err_class;
  wire  [  BA_W-1:0] first_err_bank;
  wire  [DEBT_W-1:0] first_err_lo;
  wire  [DEBT_W-1:0] first_err_hi;
  wire  [  TS_W-1:0] first_err_ts;

  dra_status #(
      .BA_W  (BA_W),
      .DEBT_W(DEBT_W),
      .TS_W  (TS_W),
      .CNT_W (CNT_W)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear_sticky   (clear_sticky),
      .cfg_apply      (cfg_apply),
      .tracking       (tracking),
      .cur_shift      (cur_shift),
      .new_shift      (new_shift),
      .cmd_ref        (cmd_ref),
      .overdue_evt    (overdue_evt),
      .excess_evt     (excess_evt),
      .bank_open_evt  (bank_open_evt),
      .config_evt     (config_evt),
      .open_bank      (open_bank),
      .lo_raw         (lo_raw),
      .hi_raw         (hi_raw),
      .err_pulse      (err_pulse),
      .err_sticky     (err_sticky),
      .overdue_count  (overdue_count),
      .excess_count   (excess_count),
      .bank_open_count(bank_open_count),
      .config_count   (config_count),
      .refresh_count  (refresh_count),
      .worst_debt     (worst_debt),
      .first_err_valid(first_err_valid),
      .first_err_class(first_err_class),
      .first_err_bank (first_err_bank),
      .first_err_lo   (first_err_lo),
      .first_err_hi   (first_err_hi),
      .first_err_ts   (first_err_ts)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    #(10 * WATCHDOG);
    $display("TEST FAILED: tb_dra_status watchdog after %0d cycles", WATCHDOG);
    $fatal(1, "watchdog");
  end

  // Model.
  bit          m_known;
  bit          m_pulse          [4];
  bit          m_sticky         [4];
  longint      m_count          [4];
  longint      m_refresh;
  int          m_worst;
  bit          m_fe_valid;
  int          m_fe_class;
  int          m_fe_bank;
  int          m_fe_lo;
  int          m_fe_hi;
  longint      m_fe_ts;
  longint      m_ts;
  int          cycle;
  int unsigned n_fails;
  int unsigned n_checks         [string];
  int unsigned n_saturated      [5];
  int unsigned n_clear_event;
  int unsigned n_capture        [4];
  int unsigned n_worst_up;
  int unsigned n_worst_down;
  int unsigned n_worst_sat;
  int unsigned n_ts_wrap;
  int unsigned n_marker_capture;
  int unsigned n_marker_clear;

  function automatic void check(string name, logic [63:0] got, logic [63:0] exp);
    if (!n_checks.exists(name)) n_checks[name] = 0;
    n_checks[name]++;
    if (got !== exp) begin
      n_fails++;
      if (n_fails <= 20)
        $display("[%0d] MISMATCH %s: expected 0x%0h got 0x%0h", cycle, name, exp, got);
    end
  endfunction

  function automatic logic [63:0] wbits(longint value, int w);
    return 64'(value) & ((64'(1) << w) - 64'(1));
  endfunction

  function automatic int ceil_div(int value, int divisor);
    int q = value / divisor;
    if (value % divisor != 0 && value > 0) q++;
    return q;
  endfunction

  // One cycle with these inputs (events already consistent).
  task automatic one_cycle(bit rst, bit clear, bit apply, bit trk, int cur_sh, int new_sh,
                           bit ref_in, bit ov, bit ex, bit bo, bit cf, int bank, int lo, int hi);
    bit raised[4];
    int low;
    rst_n = rst;
    clear_sticky = clear;
    cfg_apply = apply;
    tracking = trk;
    cur_shift = 2'(cur_sh);
    new_shift = 2'(new_sh);
    cmd_ref = ref_in;
    overdue_evt = ov;
    excess_evt = ex;
    bank_open_evt = bo;
    config_evt = cf;
    open_bank = BA_W'(bank);
    lo_raw = DEBT_W'(trk ? lo : 0);
    hi_raw = DEBT_W'(trk ? hi : 0);
    #3;
    if (m_known) begin
      check("err_pulse", 64'(err_pulse), 64'({m_pulse[3], m_pulse[2], m_pulse[1], m_pulse[0]}));
      check("err_sticky", 64'(err_sticky), 64'({m_sticky[3], m_sticky[2], m_sticky[1], m_sticky[0]
            }));
      check("overdue_count", 64'(overdue_count), wbits(m_count[0], CNT_W));
      check("excess_count", 64'(excess_count), wbits(m_count[1], CNT_W));
      check("bank_open_count", 64'(bank_open_count), wbits(m_count[2], CNT_W));
      check("config_count", 64'(config_count), wbits(m_count[3], CNT_W));
      check("refresh_count", 64'(refresh_count), wbits(m_refresh, CNT_W));
      check("worst_debt", 64'(worst_debt), wbits(longint'(m_worst), DEBT_W));
      check("first_err_valid", 64'(first_err_valid), 64'(m_fe_valid));
      check("first_err_class", 64'(first_err_class), 64'(m_fe_class));
      check("first_err_bank", 64'(first_err_bank), 64'(m_fe_bank));
      check("first_err_lo", 64'(first_err_lo), wbits(longint'(m_fe_lo), DEBT_W));
      check("first_err_hi", 64'(first_err_hi), wbits(longint'(m_fe_hi), DEBT_W));
      check("first_err_ts", 64'(first_err_ts), wbits(m_fe_ts, TS_W));
    end
    @(posedge clk);
    if (!rst) begin
      m_known = 1;
      foreach (m_pulse[c]) begin
        m_pulse[c]  = 0;
        m_sticky[c] = 0;
        m_count[c]  = 0;
      end
      m_refresh = 0;
      m_worst = NONE;
      m_fe_valid = 0;
      m_fe_class = 0;
      m_fe_bank = 0;
      m_fe_lo = 0;
      m_fe_hi = 0;
      m_fe_ts = 0;
      m_ts = 0;
    end else begin
      raised = '{ov, ex, bo, cf};
      low = -1;
      for (int c = 3; c >= 0; c--) if (raised[c]) low = c;
      foreach (m_pulse[c]) m_pulse[c] = raised[c];
      if (clear) begin
        foreach (m_sticky[c]) begin
          m_sticky[c] = raised[c];
          m_count[c]  = raised[c] ? 1 : 0;
        end
        m_refresh = ref_in ? 1 : 0;
        m_fe_valid = 0;
        m_fe_class = 0;
        m_fe_bank = 0;
        m_fe_lo = 0;
        m_fe_hi = 0;
        m_fe_ts = 0;
        if (low >= 0) n_clear_event++;
      end else begin
        foreach (m_sticky[c]) begin
          m_sticky[c] = m_sticky[c] | raised[c];
          if (raised[c] && m_count[c] < CNT_MAX) m_count[c]++;
        end
        if (ref_in && m_refresh < CNT_MAX) m_refresh++;
      end
      if (!m_fe_valid && low >= 0) begin
        m_fe_valid = 1;
        m_fe_class = low;
        m_fe_bank  = low == 2 ? bank : 0;
        m_fe_lo    = trk ? lo : 0;
        m_fe_hi    = trk ? hi : 0;
        m_fe_ts    = m_ts;
        n_capture[low]++;
        if (trk && (lo == LO_UNKNOWN || hi == HI_UNKNOWN)) n_marker_capture++;
      end
      if (clear && trk && lo == LO_UNKNOWN) n_marker_clear++;
      // Worst debt: the largest lo_raw, then its rescale at an apply.
      if (clear) m_worst = trk ? lo : NONE;
      else if (trk && lo > m_worst) m_worst = lo;
      if (apply && m_worst != NONE) begin
        int s = new_sh - cur_sh;
        int scaled = s >= 0 ? m_worst * (1 << s) : ceil_div(m_worst, 1 << -s);
        int kept = scaled < -33 ? -33 : scaled > 34 ? 34 : scaled;
        if (s > 0) n_worst_up++;
        if (s < 0 && scaled * (1 << -s) != m_worst) n_worst_down++;
        if (kept != scaled) n_worst_sat++;
        m_worst = kept;
      end
      if (m_ts == TS_MOD - 1) n_ts_wrap++;
      m_ts = (m_ts + 1) % TS_MOD;
      foreach (m_count[c]) if (m_count[c] == CNT_MAX) n_saturated[c]++;
      if (m_refresh == CNT_MAX) n_saturated[4]++;
    end
    cycle++;
    #1;
  endtask

  initial begin
    int unsigned seed;
    string       missing;
    bit          trk;
    int          cur_sh;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    m_known = 0;
    cycle = 0;
    n_fails = 0;
    n_clear_event = 0;
    n_worst_up = 0;
    n_worst_down = 0;
    n_worst_sat = 0;
    n_ts_wrap = 0;
    n_marker_capture = 0;
    n_marker_clear = 0;
    foreach (n_saturated[i]) n_saturated[i] = 0;
    foreach (n_capture[i]) n_capture[i] = 0;
    #1;
    repeat (2) one_cycle(0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0);
    // Directed: EXCESS and BANK_OPEN in one cycle (EXCESS captured, bank 0).
    one_cycle(1, 0, 0, 1, 0, 0, 1, 0, 1, 1, 0, 3, -3, -3);
    // clear_sticky in a BANK_OPEN cycle: captured afresh with its bank.
    one_cycle(1, 1, 0, 1, 0, 0, 1, 0, 0, 1, 0, 2, 1, 2);
    // A worst debt of 10 in 1x reads 34 in 4x; 5 in 4x reads 2 in 1x; NONE is kept.
    one_cycle(1, 0, 0, 1, 0, 0, 0, 1, 0, 0, 0, 0, 10, 10);
    one_cycle(1, 0, 1, 1, 0, 2, 0, 0, 0, 0, 0, 0, 0, 3);
    one_cycle(1, 1, 0, 1, 2, 2, 0, 0, 0, 0, 0, 0, 5, 6);
    one_cycle(1, 0, 1, 1, 2, 0, 0, 0, 0, 0, 0, 0, 0, 0);
    one_cycle(1, 1, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0);
    one_cycle(1, 0, 1, 0, 0, 2, 0, 0, 0, 0, 1, 0, 0, 0);
    // An apply with clear_sticky and CONFIG in one cycle.
    one_cycle(1, 1, 1, 1, 0, 1, 1, 0, 0, 0, 1, 0, -4, 4);
    // After a report the other bound is unknown: an OVERDUE captured with the
    // marker of hi, a clear while lo is unknown (the worst debt NONE, as its
    // marker is), a lo marker that never raises the worst debt, an EXCESS
    // captured with the marker of lo.
    one_cycle(1, 1, 0, 1, 0, 0, 0, 0, 0, 0, 0, 0, 2, 3);
    one_cycle(1, 0, 0, 1, 0, 0, 0, 1, 0, 0, 0, 0, 4, HI_UNKNOWN);
    one_cycle(1, 1, 0, 1, 0, 0, 1, 0, 0, 0, 0, 0, LO_UNKNOWN, -2);
    one_cycle(1, 0, 0, 1, 0, 0, 1, 0, 1, 0, 0, 0, LO_UNKNOWN, -3);
    one_cycle(1, 0, 1, 1, 0, 2, 0, 0, 0, 0, 0, 0, LO_UNKNOWN, 1);
    one_cycle(1, 0, 0, 1, 2, 2, 0, 0, 0, 0, 0, 0, -8, -6);
    // Random, with consistent events.
    trk = 1;
    cur_sh = 0;
    for (int i = 0; i < CYCLES; i++) begin
      bit rst;
      bit apply;
      bit clear;
      bit ref_in;
      bit ov;
      bit ex;
      bit bo;
      bit cf;
      int new_sh;
      int lo;
      int hi;
      rst = $urandom_range(2000, 0) != 0;
      apply = $urandom_range(30, 0) == 0;
      // Frequent clears first, then rare ones so that the counters can saturate.
      clear = $urandom_range(i < CYCLES / 2 ? 50 : 3000, 0) == 0;
      ref_in = $urandom_range(2, 0) == 0;
      new_sh = $urandom_range(2, 0);
      lo = $urandom_range(67, 0) - 33;
      hi = lo + $urandom_range(34 - lo, 0);
      // Now and then one bound unknown, never both; its class not raised.
      case ($urandom_range(
          11, 0
      ))
        0: lo = LO_UNKNOWN;
        1: hi = HI_UNKNOWN;
        default: ;
      endcase
      ov = trk && !ref_in && lo != LO_UNKNOWN && $urandom_range(12, 0) == 0;
      ex = trk && ref_in && hi != HI_UNKNOWN && $urandom_range(8, 0) == 0;
      bo = ref_in && $urandom_range(8, 0) == 0;
      cf = apply && $urandom_range(1, 0) == 0;
      one_cycle(rst, clear, apply, trk, cur_sh, new_sh, ref_in, ov, ex, bo, cf, $urandom_range(
                (1 << BA_W) - 1, 0), lo, hi);
      // The setting in force follows the apply, as dra_config's registers do.
      if (!rst) begin
        trk = 0;
        cur_sh = 0;
      end else if (apply) begin
        trk = !cf;
        cur_sh = new_sh;
      end
    end
    one_cycle(1, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0);
    $display(
        "tb_dra_status: %0d cycles, %0d mismatches; captures %0d/%0d/%0d/%0d, clear with event %0d, worst up %0d down %0d saturated %0d, ts wraps %0d, saturated cycles %0d/%0d/%0d/%0d/%0d",
        cycle, n_fails, n_capture[0], n_capture[1], n_capture[2], n_capture[3], n_clear_event,
        n_worst_up, n_worst_down, n_worst_sat, n_ts_wrap, n_saturated[0], n_saturated[1],
        n_saturated[2], n_saturated[3], n_saturated[4]);
    foreach (n_checks[name]) $display("  check %-16s evaluated %0d", name, n_checks[name]);
    missing = "";
    if (n_checks.num() != 14) missing = " a check never evaluated;";
    foreach (n_capture[c]) if (n_capture[c] == 0) missing = {missing, " a class never captured;"};
    if (n_clear_event == 0 || n_worst_up == 0 || n_worst_down == 0 || n_worst_sat == 0 ||
        n_marker_capture == 0 || n_marker_clear == 0)
      missing = {missing, " a case never reached;"};
    if (CNT_W <= 8)
      foreach (n_saturated[c])
      if (n_saturated[c] == 0) missing = {missing, " a counter never saturated;"};
    if (TS_W <= 8 && n_ts_wrap == 0) missing = {missing, " the stamp never wrapped;"};
    if (n_fails != 0 || missing != "") begin
      $display("TEST FAILED: tb_dra_status seed=%0d %0d mismatches%s", seed, n_fails, missing);
      $fatal(1, "tb_dra_status");
    end
    $display("TEST PASSED: tb_dra_status seed=%0d", seed);
    $finish;
  end
endmodule
