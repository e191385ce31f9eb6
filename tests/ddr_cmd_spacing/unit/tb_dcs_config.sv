// Unit bench for dcs_config: the configuration registers taken on cfg_apply,
// cfg_applied, cfg_err (enabled with a figure of 0) and the judged mask
// (applied, enabled, figure not 0), against a model of the specification.
module tb_dcs_config #(
    parameter int FIG_W = 8
);
  localparam int WATCHDOG_CYCLES = 100000;
  localparam int RANDOM_CYCLES = 20000;
  localparam int MAX_SHOWN = 20;
  localparam int RULES = 15;

  logic                   clk;
  logic                   rst_n;
  logic                   cfg_apply;
  logic [      RULES-1:0] cfg_rule_en;
  logic [RULES*FIG_W-1:0] cfg_figures;
  wire  [      RULES-1:0] judge_en;
  wire  [RULES*FIG_W-1:0] fig_flat;
  wire                    cfg_applied;
  wire  [      RULES-1:0] cfg_err;

  dcs_config #(
      .FIG_W(FIG_W)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg_apply  (cfg_apply),
      .cfg_rule_en(cfg_rule_en),
      .cfg_figures(cfg_figures),
      .judge_en   (judge_en),
      .fig_flat   (fig_flat),
      .cfg_applied(cfg_applied),
      .cfg_err    (cfg_err)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("TEST FAILED: tb_dcs_config watchdog after %0d cycles", WATCHDOG_CYCLES);
    $finish;
  end

  bit                      synced;
  bit                      m_applied;
  bit          [RULES-1:0] m_en;
  int unsigned             m_fig      [RULES];
  int                      checks;
  int                      errors;
  int                      applies;
  int                      zero_flags;

  task automatic check(string what, logic [255:0] got, logic [255:0] exp);
    checks++;
    if (got !== exp) begin
      errors++;
      if (errors <= MAX_SHOWN)
        $display("[%0t] MISMATCH %s: expected 0x%0h got 0x%0h", $time, what, exp, got);
    end
  endtask

  task automatic compare();
    logic [RULES-1:0] judged = 0;
    logic [RULES-1:0] zero = 0;
    logic [RULES*FIG_W-1:0] figs = 0;
    if (!synced) return;
    for (int r = 0; r < RULES; r++) begin
      zero[r] = m_applied && m_en[r] && m_fig[r] == 0;
      judged[r] = m_applied && m_en[r] && m_fig[r] != 0;
      figs[r*FIG_W+:FIG_W] = FIG_W'(m_fig[r]);
    end
    if (zero != 0) zero_flags++;
    check("cfg_applied", 256'(cfg_applied), 256'(m_applied));
    check("cfg_err", 256'(cfg_err), 256'(zero));
    check("judge_en", 256'(judge_en), 256'(judged));
    check("fig_flat", 256'(fig_flat), 256'(figs));
  endtask

  task automatic cycle(bit rst, bit apply, logic [RULES-1:0] en, logic [RULES*FIG_W-1:0] figs);
    @(negedge clk);
    rst_n = !rst;
    cfg_apply = apply;
    cfg_rule_en = en;
    cfg_figures = figs;
    #1;
    compare();
    @(posedge clk);
    if (rst) begin
      synced = 1;
      m_applied = 0;
      m_en = 0;
      foreach (m_fig[r]) m_fig[r] = 0;
    end else if (apply) begin
      applies++;
      m_applied = 1;
      m_en = en;
      for (int r = 0; r < RULES; r++) m_fig[r] = int'(figs[r*FIG_W+:FIG_W]);
    end
  endtask

  function automatic logic [RULES*FIG_W-1:0] rnd_figs(int zero_pct);
    logic [RULES*FIG_W-1:0] f;
    for (int r = 0; r < RULES; r++)
    f[r*FIG_W+:FIG_W] = $urandom_range(99, 0) < zero_pct ? '0 : FIG_W'($urandom);
    return f;
  endfunction

  initial begin
    int unsigned seed;
    rst_n = 0;
    cfg_apply = 0;
    cfg_rule_en = '0;
    cfg_figures = '0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    synced = 0;
    checks = 0;
    errors = 0;
    applies = 0;
    zero_flags = 0;
    // Directed: nothing judged before an apply whatever the pins; an apply of
    // all ones, of all zero figures, of one zero per rule, of a figure of 1;
    // reset wins over an apply at the same edge.
    repeat (3) cycle(1, 0, '1, '1);
    repeat (5) cycle(0, 0, RULES'($urandom), rnd_figs(0));
    cycle(0, 1, '1, '1);
    repeat (3) cycle(0, 0, RULES'($urandom), rnd_figs(20));
    cycle(0, 1, '1, '0);
    cycle(0, 0, '0, '1);
    for (int r = 0; r < RULES; r++) begin
      automatic logic [RULES*FIG_W-1:0] f = '1;
      f[r*FIG_W+:FIG_W] = '0;
      cycle(0, 1, '1, f);
      cycle(0, 0, RULES'($urandom), rnd_figs(50));
    end
    cycle(0, 1, 15'h5555, {RULES{FIG_W'(1)}});
    cycle(1, 1, '1, '1);
    cycle(0, 0, '1, '1);
    // Random: configuration pins change freely; applies, some zero figures,
    // resets in operation.
    for (int i = 0; i < RANDOM_CYCLES; i++) begin
      automatic int pick = $urandom_range(99, 0);
      cycle(pick < 2, pick >= 2 && pick < 12, RULES'($urandom), rnd_figs(10));
    end
    $display("tb_dcs_config: %0d checks, %0d mismatches, %0d applies, %0d cycles with cfg_err",
             checks, errors, applies, zero_flags);
    if (errors == 0 && checks > 0 && applies > 0 && zero_flags > 0)
      $display("TEST PASSED: tb_dcs_config checks=%0d", checks);
    else $display("TEST FAILED: tb_dcs_config errors=%0d checks=%0d", errors, checks);
    $finish;
  end
endmodule
