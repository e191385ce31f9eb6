// Unit bench for dcs_status: time stamp, pulses, sticky flags, saturating
// counters, command count, first-error capture and smallest spacings, with
// clear_sticky in the cycle of an event, against a model of the specification.
module tb_dcs_status #(
    parameter int BA_W  = 4,
    parameter int FIG_W = 8,
    parameter int TS_W  = 16,
    parameter int CNT_W = 16
);
  localparam int WATCHDOG_CYCLES = 300000;
  localparam int RANDOM_CYCLES = 60000;
  localparam int MAX_SHOWN = 20;
  localparam int RULES = 15;
  localparam int CLASSES = 16;
  localparam int AGE_MAX = (1 << FIG_W) - 1;
  localparam longint CNT_MAX = (longint'(1) << CNT_W) - 1;
  localparam longint TS_MOD = longint'(1) << TS_W;

  logic                     clk;
  logic                     rst_n;
  logic                     clear_sticky;
  logic                     s2_cmd;
  logic [         BA_W-1:0] s2_bank;
  logic [         TS_W-1:0] s2_ts;
  logic [        RULES-1:0] s2_observed;
  logic [        RULES-1:0] s2_broken;
  logic [  RULES*FIG_W-1:0] s2_spacing_flat;
  logic [        FIG_W-1:0] s2_low_spacing;
  logic                     overflow_evt;
  wire  [         TS_W-1:0] ts_now;
  wire  [      CLASSES-1:0] err_pulse;
  wire  [      CLASSES-1:0] err_sticky;
  wire  [CLASSES*CNT_W-1:0] err_count;
  wire  [        CNT_W-1:0] cmd_count;
  wire                      first_err_valid;
  wire  [              3:0] first_err_class;
  wire  [         BA_W-1:0] first_err_bank;
  wire  [        FIG_W-1:0] first_err_spacing;
  wire  [         TS_W-1:0] first_err_ts;
  wire  [  RULES*FIG_W-1:0] min_spacing;

  dcs_status #(
      .BA_W (BA_W),
      .FIG_W(FIG_W),
      .TS_W (TS_W),
      .CNT_W(CNT_W)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .clear_sticky     (clear_sticky),
      .s2_cmd           (s2_cmd),
      .s2_bank          (s2_bank),
      .s2_ts            (s2_ts),
      .s2_observed      (s2_observed),
      .s2_broken        (s2_broken),
      .s2_spacing_flat  (s2_spacing_flat),
      .s2_low_spacing   (s2_low_spacing),
      .overflow_evt     (overflow_evt),
      .ts_now           (ts_now),
      .err_pulse        (err_pulse),
      .err_sticky       (err_sticky),
      .err_count        (err_count),
      .cmd_count        (cmd_count),
      .first_err_valid  (first_err_valid),
      .first_err_class  (first_err_class),
      .first_err_bank   (first_err_bank),
      .first_err_spacing(first_err_spacing),
      .first_err_ts     (first_err_ts),
      .min_spacing      (min_spacing)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("TEST FAILED: tb_dcs_status watchdog after %0d cycles", WATCHDOG_CYCLES);
    $finish;
  end

  // Model state; the time stamp is counted from the cycle number of the last reset.
  bit                   synced;
  longint               cyc;
  longint               rst_cyc;
  bit     [CLASSES-1:0] m_pulse;
  bit     [CLASSES-1:0] m_sticky;
  longint               m_count          [CLASSES];
  longint               m_cmds;
  bit                   m_first;
  int                   m_first_class;
  int                   m_first_bank;
  int                   m_first_spacing;
  int                   m_first_ts;
  int                   m_min            [  RULES];

  int                   checks;
  int                   errors;
  int                   saturated;
  int                   clear_with_event;
  int                   ts_wraps;
  int                   firsts;

  task automatic check(string what, logic [63:0] got, logic [63:0] exp);
    checks++;
    if (got !== exp) begin
      errors++;
      if (errors <= MAX_SHOWN)
        $display("[%0d] MISMATCH %s: expected 0x%0h got 0x%0h", cyc, what, exp, got);
    end
  endtask

  task automatic compare();
    if (!synced) return;
    check("ts_now", 64'(ts_now), 64'((cyc - rst_cyc) % TS_MOD));
    check("err_pulse", 64'(err_pulse), 64'(m_pulse));
    check("err_sticky", 64'(err_sticky), 64'(m_sticky));
    for (int c = 0; c < CLASSES; c++) begin
      check($sformatf("err_count[%0d]", c), 64'(err_count[c*CNT_W+:CNT_W]), 64'(m_count[c]));
      if (m_count[c] == CNT_MAX) saturated++;
    end
    check("cmd_count", 64'(cmd_count), 64'(m_cmds));
    check("first_err_valid", 64'(first_err_valid), 64'(m_first));
    check("first_err_class", 64'(first_err_class), 64'(m_first ? m_first_class : 0));
    check("first_err_bank", 64'(first_err_bank), 64'(m_first ? m_first_bank : 0));
    check("first_err_spacing", 64'(first_err_spacing), 64'(m_first ? m_first_spacing : 0));
    check("first_err_ts", 64'(first_err_ts), 64'(m_first ? m_first_ts : 0));
    for (int r = 0; r < RULES; r++)
      check($sformatf("min_spacing[%0d]", r), 64'(min_spacing[r*FIG_W+:FIG_W]), 64'(m_min[r]));
  endtask

  function automatic void clear_model();
    m_sticky = 0;
    foreach (m_count[c]) m_count[c] = 0;
    m_cmds  = 0;
    m_first = 0;
    foreach (m_min[r]) m_min[r] = AGE_MAX;
  endfunction

  task automatic model_edge();
    bit [CLASSES-1:0] raised;
    cyc++;
    if (!rst_n) begin
      synced  = 1;
      rst_cyc = cyc;
      m_pulse = 0;
      clear_model();
      return;
    end
    if ((cyc - rst_cyc) % TS_MOD == 0) ts_wraps++;
    raised  = {overflow_evt, s2_broken};
    m_pulse = raised;
    if (clear_sticky) begin
      if (raised != 0 || s2_cmd) clear_with_event++;
      clear_model();
    end
    m_sticky |= raised;
    for (int c = 0; c < CLASSES; c++) if (raised[c] && m_count[c] < CNT_MAX) m_count[c]++;
    if (s2_cmd && m_cmds < CNT_MAX) m_cmds++;
    for (int r = 0; r < RULES; r++)
      if (s2_observed[r] && int'(s2_spacing_flat[r*FIG_W+:FIG_W]) < m_min[r])
        m_min[r] = int'(s2_spacing_flat[r*FIG_W+:FIG_W]);
    if (!m_first && raised != 0) begin
      firsts++;
      m_first = 1;
      for (int c = CLASSES - 1; c >= 0; c--) if (raised[c]) m_first_class = c;
      m_first_bank = int'(s2_bank);
      m_first_spacing = int'(s2_low_spacing);
      m_first_ts = int'(s2_ts);
    end
  endtask

  // One S2 cycle: a command observing `obs`, breaking `brk` (a subset), maybe dropped.
  task automatic cycle(bit rst, bit clear, bit cmd, logic [RULES-1:0] obs, logic [RULES-1:0] brk,
                       bit drop);
    @(negedge clk);
    rst_n = !rst;
    clear_sticky = clear;
    s2_cmd = cmd;
    s2_observed = cmd ? obs : '0;
    s2_broken = cmd ? (obs & brk) : '0;
    overflow_evt = drop && s2_broken != 0;
    s2_bank = BA_W'($urandom);
    s2_ts = TS_W'($urandom);
    s2_low_spacing = FIG_W'($urandom);
    for (int r = 0; r < RULES; r++)
      s2_spacing_flat[r*FIG_W+:FIG_W] = $urandom_range(3, 0) == 0 ? FIG_W'($urandom) :
          FIG_W'($urandom_range(12, 0));
    #1;
    compare();
    @(posedge clk);
    model_edge();
  endtask

  function automatic logic [RULES-1:0] rnd_mask(int pct);
    logic [RULES-1:0] m = 0;
    for (int r = 0; r < RULES; r++) m[r] = $urandom_range(99, 0) < pct;
    return m;
  endfunction

  initial begin
    int unsigned seed;
    rst_n = 0;
    clear_sticky = 0;
    s2_cmd = 0;
    s2_bank = '0;
    s2_ts = '0;
    s2_observed = '0;
    s2_broken = '0;
    s2_spacing_flat = '0;
    s2_low_spacing = '0;
    overflow_evt = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    synced = 0;
    cyc = 0;
    rst_cyc = 0;
    checks = 0;
    errors = 0;
    saturated = 0;
    clear_with_event = 0;
    ts_wraps = 0;
    firsts = 0;
    // Directed: every class alone; two rules at once (lowest captured); a
    // clear with an event and without; overflow with its rule; a reset in operation.
    repeat (3) cycle(1, 0, 0, 0, 0, 0);
    for (int r = 0; r < RULES; r++) begin
      cycle(0, 0, 1, RULES'(1 << r), RULES'(1 << r), 0);
      cycle(0, 1, 1, RULES'(1 << r), RULES'(1 << r), r % 2 == 0);
      cycle(0, 0, 0, 0, 0, 0);
    end
    cycle(0, 1, 1, 15'h0300, 15'h0300, 1);
    cycle(0, 1, 0, 0, 0, 0);
    cycle(0, 0, 1, '1, 15'h4001, 1);
    cycle(1, 1, 1, '1, '1, 1);
    cycle(0, 0, 1, '1, 0, 0);
    // Saturation: the same class every cycle until its counter stops.
    for (longint i = 0; i < CNT_MAX + 3 && i < 70000; i++) cycle(0, 0, 1, 15'h0001, 15'h0001, 0);
    // Random.
    for (int i = 0; i < RANDOM_CYCLES; i++) begin
      automatic int pick = $urandom_range(999, 0);
      cycle(pick < 2, $urandom_range(49, 0) == 0, $urandom_range(3, 0) != 0, rnd_mask(30), rnd_mask(
            20), $urandom_range(3, 0) == 0);
    end
    $display(
        "tb_dcs_status: %0d checks, %0d mismatches; saturated counters %0d, clears with an event %0d, stamp wraps %0d, first errors %0d",
        checks, errors, saturated, clear_with_event, ts_wraps, firsts);
    if (errors == 0 && checks > 0 && saturated > 0 && clear_with_event > 0 && firsts > 1)
      $display("TEST PASSED: tb_dcs_status checks=%0d", checks);
    else $display("TEST FAILED: tb_dcs_status errors=%0d checks=%0d", errors, checks);
    $finish;
  end
endmodule
