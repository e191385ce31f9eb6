// Top-level bench of ddr_cmd_spacing: clock, pin interface, the design and the
// test named by +test=<name>, seeded by +seed=<N>.
module tb_ddr_cmd_spacing;
  import dcs_tb_pkg::*;

  localparam int CLK_HALF = 5;  // a 10-unit period stands for 10 ns, 100 MHz

  logic clk;

  dcs_tb_if #(
      .BANKS     (TB_BANKS),
      .ROW_W     (TB_ROW_W),
      .TS_W      (TB_TS_W),
      .CNT_W     (TB_CNT_W),
      .FIG_W     (TB_FIG_W),
      .VIOL_DEPTH(TB_VIOL_DEPTH)
  ) dut_if (
      .clk(clk)
  );

  ddr_cmd_spacing #(
      .BANKS     (TB_BANKS),
      .ROW_W     (TB_ROW_W),
      .TS_W      (TB_TS_W),
      .CNT_W     (TB_CNT_W),
      .FIG_W     (TB_FIG_W),
      .VIOL_DEPTH(TB_VIOL_DEPTH)
  ) u_dut (
      .clk              (clk),
      .rst_n            (dut_if.rst_n),
      .s_ddr_reset_n    (dut_if.s_ddr_reset_n),
      .s_ddr_cs_n       (dut_if.s_ddr_cs_n),
      .s_ddr_ras_n      (dut_if.s_ddr_ras_n),
      .s_ddr_cas_n      (dut_if.s_ddr_cas_n),
      .s_ddr_we_n       (dut_if.s_ddr_we_n),
      .s_ddr_ba         (dut_if.s_ddr_ba),
      .s_ddr_addr       (dut_if.s_ddr_addr),
      .cfg_apply        (dut_if.cfg_apply),
      .cfg_rule_en      (dut_if.cfg_rule_en),
      .cfg_figures      (dut_if.cfg_figures),
      .clear_sticky     (dut_if.clear_sticky),
      .m_viol_valid     (dut_if.m_viol_valid),
      .m_viol_ready     (dut_if.m_viol_ready),
      .m_viol_rules     (dut_if.m_viol_rules),
      .m_viol_kind      (dut_if.m_viol_kind),
      .m_viol_bank      (dut_if.m_viol_bank),
      .m_viol_spacing   (dut_if.m_viol_spacing),
      .m_viol_ts        (dut_if.m_viol_ts),
      .viol_occupancy   (dut_if.viol_occupancy),
      .err_pulse        (dut_if.err_pulse),
      .err_sticky       (dut_if.err_sticky),
      .err_count        (dut_if.err_count),
      .cmd_count        (dut_if.cmd_count),
      .first_err_valid  (dut_if.first_err_valid),
      .first_err_class  (dut_if.first_err_class),
      .first_err_bank   (dut_if.first_err_bank),
      .first_err_spacing(dut_if.first_err_spacing),
      .first_err_ts     (dut_if.first_err_ts),
      .min_spacing      (dut_if.min_spacing),
      .cfg_applied      (dut_if.cfg_applied),
      .cfg_err          (dut_if.cfg_err)
  );

  initial begin
    clk = 1'b0;
    forever #(CLK_HALF) clk = ~clk;
  end

  initial begin
    string       test_name;
    int unsigned seed;
    dcs_test     test;
    if (!$value$plusargs("test=%s", test_name)) test_name = "rule_edges";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    test = dcs_make_test(test_name, dut_if, seed);
    if (test == null) begin
      $display("TEST FAILED: %s seed=%0d unknown test name", test_name, seed);
      $fatal(1, "unknown test %s", test_name);
    end
    test.run();
  end
endmodule
