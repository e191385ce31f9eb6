// Unit bench of dra_cmd_in: every truth-table row, device reset and random
// pins against a model of the specification's command decode, one S0 stage.
module tb_dra_cmd_in #(
    parameter int BA_W  = 4,
    parameter int ROW_W = 16
);
  localparam int CYCLES = 20000;
  localparam int WATCHDOG = 40000;

  logic             clk;
  logic             s_ddr_reset_n;
  logic             s_ddr_cs_n;
  logic             s_ddr_ras_n;
  logic             s_ddr_cas_n;
  logic             s_ddr_we_n;
  logic [ BA_W-1:0] s_ddr_ba;
  logic [ROW_W-1:0] s_ddr_addr;
  wire              dev_reset;
  wire  [ BA_W-1:0] cmd_bank;
  wire              cmd_act;
  wire              cmd_pre;
  wire              cmd_pall;
  wire              cmd_ref;

  dra_cmd_in #(
      .BA_W (BA_W),
      .ROW_W(ROW_W)
  ) u_dut (
      .clk          (clk),
      .s_ddr_reset_n(s_ddr_reset_n),
      .s_ddr_cs_n   (s_ddr_cs_n),
      .s_ddr_ras_n  (s_ddr_ras_n),
      .s_ddr_cas_n  (s_ddr_cas_n),
      .s_ddr_we_n   (s_ddr_we_n),
      .s_ddr_ba     (s_ddr_ba),
      .s_ddr_addr   (s_ddr_addr),
      .dev_reset    (dev_reset),
      .cmd_bank     (cmd_bank),
      .cmd_act      (cmd_act),
      .cmd_pre      (cmd_pre),
      .cmd_pall     (cmd_pall),
      .cmd_ref      (cmd_ref)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    #(10 * WATCHDOG);
    $display("TEST FAILED: tb_dra_cmd_in watchdog after %0d cycles", WATCHDOG);
    $fatal(1, "watchdog");
  end

  // Model: the pins registered at the last edge.
  logic                   m_reset_n;
  logic        [     3:0] m_ctl;
  logic                   m_a10;
  logic        [BA_W-1:0] m_ba;
  bit                     m_known;
  int                     cycle;
  int unsigned            n_fails;
  int unsigned            n_checks  [string];
  int unsigned            n_kind    [5];  // none, ACT, PRE, PALL, REF seen

  function automatic void check(string name, logic [63:0] got, logic [63:0] exp);
    if (!n_checks.exists(name)) n_checks[name] = 0;
    n_checks[name]++;
    if (got !== exp) begin
      n_fails++;
      if (n_fails <= 20)
        $display("[%0d] MISMATCH %s: expected 0x%0h got 0x%0h", cycle, name, exp, got);
    end
  endfunction

  task automatic drive_pins(bit reset_n, logic [3:0] ctl, bit a10);
    s_ddr_reset_n = reset_n;
    {s_ddr_cs_n, s_ddr_ras_n, s_ddr_cas_n, s_ddr_we_n} = ctl;
    s_ddr_ba = BA_W'($urandom);
    s_ddr_addr = ROW_W'($urandom);
    s_ddr_addr[10] = a10;
  endtask

  // One cycle: pins driven after the edge, outputs checked mid-cycle, then the
  // edge that registers the pins.
  task automatic one_cycle(bit reset_n, logic [3:0] ctl, bit a10);
    bit exp_act;
    bit exp_pre;
    bit exp_pall;
    bit exp_ref;
    drive_pins(reset_n, ctl, a10);
    #3;
    if (m_known) begin
      exp_act  = m_reset_n && m_ctl == 4'b0011;
      exp_pre  = m_reset_n && m_ctl == 4'b0010 && !m_a10;
      exp_pall = m_reset_n && m_ctl == 4'b0010 && m_a10;
      exp_ref  = m_reset_n && m_ctl == 4'b0001;
      check("dev_reset", 64'(dev_reset), 64'(!m_reset_n));
      check("cmd_bank", 64'(cmd_bank), 64'(m_ba));
      check("cmd_act", 64'(cmd_act), 64'(exp_act));
      check("cmd_pre", 64'(cmd_pre), 64'(exp_pre));
      check("cmd_pall", 64'(cmd_pall), 64'(exp_pall));
      check("cmd_ref", 64'(cmd_ref), 64'(exp_ref));
      n_kind[exp_act?1 : exp_pre?2 : exp_pall?3 : exp_ref?4 : 0]++;
    end
    @(posedge clk);
    m_reset_n = s_ddr_reset_n;
    m_ctl = {s_ddr_cs_n, s_ddr_ras_n, s_ddr_cas_n, s_ddr_we_n};
    m_a10 = s_ddr_addr[10];
    m_ba = s_ddr_ba;
    m_known = 1;
    cycle++;
    #1;
  endtask

  initial begin
    int unsigned seed;
    string       missing;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    m_known = 0;
    cycle   = 0;
    n_fails = 0;
    foreach (n_kind[i]) n_kind[i] = 0;
    #1;
    // Directed: every control word with addr[10] low and high, out of and in
    // device reset, also back to back with the same word.
    for (int rst = 1; rst >= 0; rst--)
    for (int ctl = 0; ctl < 16; ctl++)
    for (int a10 = 0; a10 < 2; a10++) begin
      one_cycle(rst[0], 4'(ctl), a10[0]);
      one_cycle(rst[0], 4'(ctl), a10[0]);
    end
    // Random pins, device reset now and then.
    for (int i = 0; i < CYCLES; i++)
    one_cycle($urandom_range(15, 0) != 0, 4'($urandom), 1'($urandom));
    one_cycle(1, 4'b0111, 0);
    $display(
        "tb_dra_cmd_in: %0d cycles, %0d mismatches; kinds none=%0d ACT=%0d PRE=%0d PALL=%0d REF=%0d",
        cycle, n_fails, n_kind[0], n_kind[1], n_kind[2], n_kind[3], n_kind[4]);
    missing = "";
    foreach (n_checks[name]) $display("  check %-10s evaluated %0d", name, n_checks[name]);
    if (n_checks.num() != 6) missing = " a check never evaluated;";
    foreach (n_kind[i])
    if (n_kind[i] == 0) missing = {missing, $sformatf(" kind %0d never decoded;", i)};
    if (n_fails != 0 || missing != "") begin
      $display("TEST FAILED: tb_dra_cmd_in seed=%0d %0d mismatches%s", seed, n_fails, missing);
      $fatal(1, "tb_dra_cmd_in");
    end
    $display("TEST PASSED: tb_dra_cmd_in seed=%0d", seed);
    $finish;
  end
endmodule
