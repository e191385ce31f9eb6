// Top-level bench of ddr_refresh_auditor: clock, pin interface, the design
// and the test named by +test=<name>, seeded by +seed=<N>.
module tb_ddr_refresh_auditor;
  import dra_tb_pkg::*;

  localparam int CLK_HALF = 5;  // a 10-unit period stands for 10 ns, 100 MHz

  logic clk;

  dra_tb_if #(
      .BANKS(TB_BANKS),
      .ROW_W(TB_ROW_W),
      .INTERVAL_W(TB_INTERVAL_W),
      .DEBT_W(TB_DEBT_W),
      .TS_W(TB_TS_W),
      .CNT_W(TB_CNT_W)
  ) dut_if (
      .clk(clk)
  );

  ddr_refresh_auditor #(
      .BANKS(TB_BANKS),
      .ROW_W(TB_ROW_W),
      .INTERVAL_W(TB_INTERVAL_W),
      .DEBT_W(TB_DEBT_W),
      .TS_W(TB_TS_W),
      .CNT_W(TB_CNT_W)
  ) u_dut (
      .clk               (clk),
      .rst_n             (dut_if.rst_n),
      .s_ddr_reset_n     (dut_if.s_ddr_reset_n),
      .s_ddr_cs_n        (dut_if.s_ddr_cs_n),
      .s_ddr_ras_n       (dut_if.s_ddr_ras_n),
      .s_ddr_cas_n       (dut_if.s_ddr_cas_n),
      .s_ddr_we_n        (dut_if.s_ddr_we_n),
      .s_ddr_ba          (dut_if.s_ddr_ba),
      .s_ddr_addr        (dut_if.s_ddr_addr),
      .cfg_apply         (dut_if.cfg_apply),
      .cfg_interval      (dut_if.cfg_interval),
      .cfg_fgr_mode      (dut_if.cfg_fgr_mode),
      .cfg_postpone_limit(dut_if.cfg_postpone_limit),
      .cfg_pullin_limit  (dut_if.cfg_pullin_limit),
      .clear_sticky      (dut_if.clear_sticky),
      .debt_valid        (dut_if.debt_valid),
      .debt_lo           (dut_if.debt_lo),
      .debt_hi           (dut_if.debt_hi),
      .debt_exact        (dut_if.debt_exact),
      .debt_waiting      (dut_if.debt_waiting),
      .worst_debt        (dut_if.worst_debt),
      .refresh_count     (dut_if.refresh_count),
      .cfg_applied       (dut_if.cfg_applied),
      .cfg_bad           (dut_if.cfg_bad),
      .bank_open         (dut_if.bank_open),
      .bank_unknown      (dut_if.bank_unknown),
      .err_pulse         (dut_if.err_pulse),
      .err_sticky        (dut_if.err_sticky),
      .overdue_count     (dut_if.overdue_count),
      .excess_count      (dut_if.excess_count),
      .bank_open_count   (dut_if.bank_open_count),
      .config_count      (dut_if.config_count),
      .first_err_valid   (dut_if.first_err_valid),
      .first_err_class   (dut_if.first_err_class),
      .first_err_bank    (dut_if.first_err_bank),
      .first_err_lo      (dut_if.first_err_lo),
      .first_err_hi      (dut_if.first_err_hi),
      .first_err_ts      (dut_if.first_err_ts)
  );

  initial begin
    clk = 1'b0;
    forever #(CLK_HALF) clk = ~clk;
  end

  initial begin
    string       test_name;
    int unsigned seed;
    dra_test     test;
    if (!$value$plusargs("test=%s", test_name)) test_name = "legal_random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    test = dra_make_test(test_name, dut_if, seed);
    if (test == null) begin
      $display("TEST FAILED: %s seed=%0d unknown test name", test_name, seed);
      $fatal(1, "unknown test %s", test_name);
    end
    test.run();
  end
endmodule
