// Unit bench for dcs_cmd_in: the S0 input registers and the command flags,
// checked every cycle against the specification's truth table (the project's
// command decode), device-reset rule and flag definitions.
module tb_dcs_cmd_in #(
    parameter int BA_W  = 4,
    parameter int ROW_W = 16
);
  localparam int WATCHDOG_CYCLES = 100000;
  localparam int RANDOM_CYCLES = 20000;
  localparam int MAX_SHOWN = 20;

  // Kind codes from the specification, kept apart from the RTL headers.
  localparam logic [3:0] K_DESELECT = 4'd0;
  localparam logic [3:0] K_NOP = 4'd1;
  localparam logic [3:0] K_ACT = 4'd2;
  localparam logic [3:0] K_RD = 4'd3;
  localparam logic [3:0] K_WR = 4'd4;
  localparam logic [3:0] K_PRE = 4'd5;
  localparam logic [3:0] K_PREA = 4'd6;
  localparam logic [3:0] K_REF = 4'd7;
  localparam logic [3:0] K_MRW = 4'd8;
  localparam logic [3:0] K_RSVD = 4'd9;

  logic             clk;
  logic             s_ddr_reset_n;
  logic             s_ddr_cs_n;
  logic             s_ddr_ras_n;
  logic             s_ddr_cas_n;
  logic             s_ddr_we_n;
  logic [ BA_W-1:0] s_ddr_ba;
  logic [ROW_W-1:0] s_ddr_addr;
  wire              dev_reset;
  wire  [      3:0] cmd_kind;
  wire  [ BA_W-1:0] cmd_bank;
  wire              cmd_any;
  wire              cmd_act;
  wire              cmd_rd;
  wire              cmd_wr;
  wire              cmd_pre;
  wire              cmd_pall;
  wire              cmd_ref;
  wire              cmd_mrw;

  dcs_cmd_in #(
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
      .cmd_kind     (cmd_kind),
      .cmd_bank     (cmd_bank),
      .cmd_any      (cmd_any),
      .cmd_act      (cmd_act),
      .cmd_rd       (cmd_rd),
      .cmd_wr       (cmd_wr),
      .cmd_pre      (cmd_pre),
      .cmd_pall     (cmd_pall),
      .cmd_ref      (cmd_ref),
      .cmd_mrw      (cmd_mrw)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("TEST FAILED: tb_dcs_cmd_in watchdog after %0d cycles", WATCHDOG_CYCLES);
    $finish;
  end

  // The pins registered at the last edge (the model's S0).
  logic              s0_reset_n;
  logic              s0_cs_n;
  logic              s0_ras_n;
  logic              s0_cas_n;
  logic              s0_we_n;
  logic   [BA_W-1:0] s0_ba;
  logic              s0_a10;  // the only address bit the decode reads
  bit                s0_valid;

  int                checks;
  int                errors;
  longint            kind_seen                                        [10];
  longint            dev_reset_seen;

  function automatic logic [3:0] spec_kind();
    if (!s0_reset_n || s0_cs_n) return K_DESELECT;
    case ({
      s0_ras_n, s0_cas_n, s0_we_n
    })
      3'b111:  return K_NOP;
      3'b011:  return K_ACT;
      3'b101:  return K_RD;
      3'b100:  return K_WR;
      3'b010:  return s0_a10 ? K_PREA : K_PRE;
      3'b001:  return K_REF;
      3'b000:  return K_MRW;
      default: return K_RSVD;
    endcase
  endfunction

  task automatic check(string what, logic [31:0] got, logic [31:0] exp);
    checks++;
    if (got !== exp) begin
      errors++;
      if (errors <= MAX_SHOWN)
        $display("[%0t] MISMATCH %s: expected 0x%0h got 0x%0h", $time, what, exp, got);
    end
  endtask

  // Mid-cycle: the outputs decode the pins registered at the last edge.
  task automatic compare();
    logic [3:0] k;
    if (!s0_valid) return;
    k = spec_kind();
    kind_seen[k]++;
    if (!s0_reset_n) dev_reset_seen++;
    check("dev_reset", 32'(dev_reset), 32'(!s0_reset_n));
    check("cmd_kind", 32'(cmd_kind), 32'(k));
    check("cmd_bank", 32'(cmd_bank), 32'(s0_ba));
    check("cmd_any", 32'(cmd_any), 32'(k != K_DESELECT && k != K_NOP));
    check("cmd_act", 32'(cmd_act), 32'(k == K_ACT));
    check("cmd_rd", 32'(cmd_rd), 32'(k == K_RD));
    check("cmd_wr", 32'(cmd_wr), 32'(k == K_WR));
    check("cmd_pre", 32'(cmd_pre), 32'(k == K_PRE));
    check("cmd_pall", 32'(cmd_pall), 32'(k == K_PREA));
    check("cmd_ref", 32'(cmd_ref), 32'(k == K_REF));
    check("cmd_mrw", 32'(cmd_mrw), 32'(k == K_MRW));
  endtask

  // One cycle: new pins just after the falling edge, outputs compared, then the
  // model registers the pins at the rising edge.
  task automatic cycle(logic reset_n, logic cs_n, logic [2:0] rcw, logic [BA_W-1:0] ba,
                       logic [ROW_W-1:0] addr);
    @(negedge clk);
    s_ddr_reset_n = reset_n;
    s_ddr_cs_n = cs_n;
    {s_ddr_ras_n, s_ddr_cas_n, s_ddr_we_n} = rcw;
    s_ddr_ba = ba;
    s_ddr_addr = addr;
    #1;
    compare();
    @(posedge clk);
    s0_reset_n = reset_n;
    s0_cs_n = cs_n;
    {s0_ras_n, s0_cas_n, s0_we_n} = rcw;
    s0_ba = ba;
    s0_a10 = addr[10];
    s0_valid = 1;
  endtask

  initial begin
    int unsigned seed;
    {s_ddr_reset_n, s_ddr_cs_n, s_ddr_ras_n, s_ddr_cas_n, s_ddr_we_n} = '1;
    s_ddr_ba = '0;
    s_ddr_addr = '0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    checks = 0;
    errors = 0;
    s0_valid = 0;
    dev_reset_seen = 0;
    foreach (kind_seen[i]) kind_seen[i] = 0;
    // Directed: every row of the truth table with addr[10] both ways, under
    // and out of device reset, each bank.
    for (int rst = 0; rst < 2; rst++)
    for (int cs = 0; cs < 2; cs++)
    for (int rcw = 0; rcw < 8; rcw++)
    for (int a10 = 0; a10 < 2; a10++) begin
      automatic logic [ROW_W-1:0] addr = ROW_W'($urandom);
      addr[10] = a10[0];
      cycle(rst[0], cs[0], rcw[2:0], BA_W'($urandom), addr);
    end
    for (int b = 0; b < (1 << BA_W); b++) cycle(1'b1, 1'b0, 3'b011, BA_W'(b), ROW_W'($urandom));
    // Back to back commands of every kind, then random pins with device resets.
    for (int i = 0; i < RANDOM_CYCLES; i++)
    cycle(($urandom_range(15, 0) != 0), ($urandom_range(3, 0) == 0), 3'($urandom), BA_W'($urandom),
          ROW_W'($urandom));
    cycle(1'b1, 1'b1, 3'b111, '0, '0);
    $display("tb_dcs_cmd_in: %0d checks, %0d mismatches, %0d device-reset cycles", checks, errors,
             dev_reset_seen);
    for (int i = 0; i < 10; i++)
    $display("tb_dcs_cmd_in: kind %0d decoded %0d times", i, kind_seen[i]);
    for (int i = 0; i < 10; i++)
    if (kind_seen[i] == 0) begin
      errors++;
      $display("tb_dcs_cmd_in: kind %0d never decoded", i);
    end
    if (errors == 0 && checks > 0 && dev_reset_seen > 0)
      $display("TEST PASSED: tb_dcs_cmd_in checks=%0d", checks);
    else $display("TEST FAILED: tb_dcs_cmd_in errors=%0d checks=%0d", errors, checks);
    $finish;
  end
endmodule
