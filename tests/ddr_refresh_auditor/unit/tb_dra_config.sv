// Unit bench of dra_config: the validity rule, the figures of each mode and the
// registers taken at an apply, against a model of the specification's
// configuration rules; every invalid reason, quasi-static pins, reset in operation.
module tb_dra_config #(
    parameter int INTERVAL_W = 16,
    parameter int DEBT_W     = 7
);
  localparam int CYCLES = 20000;
  localparam int WATCHDOG = 40000;

  logic                  clk;
  logic                  rst_n;
  logic                  cfg_apply;
  logic [INTERVAL_W-1:0] cfg_interval;
  logic [           1:0] cfg_fgr_mode;
  logic [           3:0] cfg_postpone_limit;
  logic [           3:0] cfg_pullin_limit;
  wire                   new_valid;
  wire  [           1:0] new_shift;
  wire  [    DEBT_W-1:0] new_d_hi;
  wire  [    DEBT_W-1:0] new_d_lo;
  wire                   config_evt;
  wire                   applied;
  wire                   tracking;
  wire                   cfg_bad;
  wire  [           1:0] cur_shift;
  wire  [INTERVAL_W-1:0] cur_interval_m1;
  wire  [    DEBT_W-1:0] cur_lim_hi;
  wire  [    DEBT_W-1:0] cur_lim_lo;

  dra_config #(
      .INTERVAL_W(INTERVAL_W),
      .DEBT_W    (DEBT_W)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_apply         (cfg_apply),
      .cfg_interval      (cfg_interval),
      .cfg_fgr_mode      (cfg_fgr_mode),
      .cfg_postpone_limit(cfg_postpone_limit),
      .cfg_pullin_limit  (cfg_pullin_limit),
      .new_valid         (new_valid),
      .new_shift         (new_shift),
      .new_d_hi          (new_d_hi),
      .new_d_lo          (new_d_lo),
      .config_evt        (config_evt),
      .applied           (applied),
      .tracking          (tracking),
      .cfg_bad           (cfg_bad),
      .cur_shift         (cur_shift),
      .cur_interval_m1   (cur_interval_m1),
      .cur_lim_hi        (cur_lim_hi),
      .cur_lim_lo        (cur_lim_lo)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    #(10 * WATCHDOG);
    $display("TEST FAILED: tb_dra_config watchdog after %0d cycles", WATCHDOG);
    $fatal(1, "watchdog");
  end

  // Model registers.
  bit          m_known;
  bit          m_applied;
  bit          m_tracking;
  bit          m_bad;
  int          m_shift;
  int          m_interval_m1;
  int          m_lim_hi;
  int          m_lim_lo;
  int          cycle;
  int unsigned n_fails;
  int unsigned n_checks      [string];
  int unsigned n_reason      [5];
  int unsigned n_valid_mode  [3];

  function automatic void check(string name, logic [63:0] got, logic [63:0] exp);
    if (!n_checks.exists(name)) n_checks[name] = 0;
    n_checks[name]++;
    if (got !== exp) begin
      n_fails++;
      if (n_fails <= 20)
        $display("[%0d] MISMATCH %s: expected 0x%0h got 0x%0h", cycle, name, exp, got);
    end
  endfunction

  // A signed figure as the w-bit two's complement pattern on a port.
  function automatic logic [63:0] wbits(int value, int w);
    return 64'(longint'(value)) & ((64'(1) << w) - 64'(1));
  endfunction

  // The setting on the pins, as the specification's rules read it.
  function automatic int pin_shift();
    return cfg_fgr_mode == 2'd3 ? 0 : int'(cfg_fgr_mode);
  endfunction

  function automatic bit pin_valid();
    return cfg_fgr_mode != 2'd3 && cfg_postpone_limit <= 4'd8 && cfg_pullin_limit <= 4'd8 &&
        (int'(cfg_interval) >> pin_shift()) >= 1 &&
        (int'(cfg_interval) & ((1 << pin_shift()) - 1)) == 0;
  endfunction

  task automatic one_cycle(bit rst, bit apply, int mode, logic [INTERVAL_W-1:0] interval, int post,
                           int pull);
    bit valid;
    rst_n = rst;
    cfg_apply = apply;
    cfg_fgr_mode = 2'(mode);
    cfg_interval = interval;
    cfg_postpone_limit = 4'(post);
    cfg_pullin_limit = 4'(pull);
    #3;
    valid = pin_valid();
    check("new_valid", 64'(new_valid), 64'(valid));
    check("new_shift", 64'(new_shift), 64'(pin_shift()));
    if (valid) begin
      check("new_d_hi", 64'(new_d_hi), wbits(post << pin_shift(), DEBT_W));
      check("new_d_lo", 64'(new_d_lo), wbits(-(pull << pin_shift()), DEBT_W));
    end
    if (rst) check("config_evt", 64'(config_evt), 64'(apply && !valid));
    if (m_known) begin
      check("applied", 64'(applied), 64'(m_applied));
      check("tracking", 64'(tracking), 64'(m_tracking));
      check("cfg_bad", 64'(cfg_bad), 64'(m_bad));
      check("cur_shift", 64'(cur_shift), 64'(m_shift));
      // The figures of an invalid setting are not used; the specification
      // leaves them to the formulas.
      if (!m_bad) begin
        check("cur_interval_m1", 64'(cur_interval_m1), wbits(m_interval_m1, INTERVAL_W));
        check("cur_lim_hi", 64'(cur_lim_hi), wbits(m_lim_hi, DEBT_W));
        check("cur_lim_lo", 64'(cur_lim_lo), wbits(m_lim_lo, DEBT_W));
      end
    end
    @(posedge clk);
    if (!rst) begin
      m_known = 1;
      m_applied = 0;
      m_tracking = 0;
      m_bad = 0;
      m_shift = 0;
      m_interval_m1 = 0;
      m_lim_hi = 0;
      m_lim_lo = 0;
    end else if (apply) begin
      m_applied = 1;
      m_bad = !valid;
      m_tracking = valid;
      m_shift = pin_shift();
      m_interval_m1 = (int'(cfg_interval) >> pin_shift()) - 1;
      m_lim_hi = (post << pin_shift()) + 1;
      m_lim_lo = -(pull << pin_shift());
      if (valid) n_valid_mode[pin_shift()]++;
      else begin
        if (mode == 3) n_reason[0]++;
        if (post > 8) n_reason[1]++;
        if (pull > 8) n_reason[2]++;
        if ((int'(cfg_interval) >> pin_shift()) < 1) n_reason[3]++;
        if (mode != 3 && (int'(cfg_interval) & ((1 << pin_shift()) - 1)) != 0) n_reason[4]++;
      end
    end
    cycle++;
    #1;
  endtask

  function automatic logic [INTERVAL_W-1:0] rnd_interval();
    int unsigned pick = $urandom_range(5, 0);
    case (pick)
      0: return INTERVAL_W'($urandom_range(3, 0));
      1: return '1;
      2: return INTERVAL_W'($urandom);
      default: return INTERVAL_W'($urandom_range(64, 1));
    endcase
  endfunction

  initial begin
    int unsigned seed;
    string       missing;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    m_known = 0;
    cycle   = 0;
    n_fails = 0;
    foreach (n_reason[i]) n_reason[i] = 0;
    foreach (n_valid_mode[i]) n_valid_mode[i] = 0;
    #1;
    repeat (3) one_cycle(0, 0, 0, 8, 8, 8);
    // Directed: each mode with every limit and the smallest intervals.
    for (int mode = 0; mode < 4; mode++)
    for (int lim = 0; lim < 16; lim++)
    for (int interval = 0; interval < 10; interval++) begin
      one_cycle(1, 1, mode, INTERVAL_W'(interval), lim, 15 - lim);
      one_cycle(1, 0, $urandom_range(3, 0), INTERVAL_W'($urandom), $urandom_range(15, 0),
                $urandom_range(15, 0));
    end
    // Largest interval in each mode.
    for (int mode = 0; mode < 3; mode++) begin
      one_cycle(1, 1, mode, '1, 8, 8);
      one_cycle(1, 0, 0, 0, 15, 15);
    end
    // An apply at the same edge as a reset: the reset wins.
    one_cycle(0, 1, 1, 40, 2, 2);
    one_cycle(1, 0, 1, 40, 2, 2);
    // Random, quasi-static pins between applies, reset now and then.
    for (int i = 0; i < CYCLES; i++)
    one_cycle($urandom_range(300, 0) != 0, $urandom_range(7, 0) == 0, $urandom_range(3, 0),
              rnd_interval(), $urandom_range(10, 0), $urandom_range(10, 0));
    one_cycle(1, 0, 0, 8, 8, 8);
    $display(
        "tb_dra_config: %0d cycles, %0d mismatches; valid applies 1x=%0d 2x=%0d 4x=%0d; invalid mode=%0d postpone=%0d pullin=%0d interval=%0d remainder=%0d",
        cycle, n_fails, n_valid_mode[0], n_valid_mode[1], n_valid_mode[2], n_reason[0],
        n_reason[1], n_reason[2], n_reason[3], n_reason[4]);
    foreach (n_checks[name]) $display("  check %-16s evaluated %0d", name, n_checks[name]);
    missing = "";
    if (n_checks.num() != 12) missing = " a check never evaluated;";
    foreach (n_reason[i])
    if (n_reason[i] == 0) missing = {missing, " an invalid reason never applied;"};
    foreach (n_valid_mode[i])
    if (n_valid_mode[i] == 0) missing = {missing, " a mode never applied;"};
    if (n_fails != 0 || missing != "") begin
      $display("TEST FAILED: tb_dra_config seed=%0d %0d mismatches%s", seed, n_fails, missing);
      $fatal(1, "tb_dra_config");
    end
    $display("TEST PASSED: tb_dra_config seed=%0d", seed);
    $finish;
  end
endmodule
