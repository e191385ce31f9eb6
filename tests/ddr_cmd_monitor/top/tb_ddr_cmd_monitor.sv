// Top-level bench of ddr_cmd_monitor: clock, pin interface, the design, a
// fault-injection hook into its bank table, and the test named by
// +test=<name>, seeded by +seed=<N>.
module tb_ddr_cmd_monitor;
  import dcm_tb_pkg::*;

  localparam int CLK_HALF = 5;  // a 10-unit period stands for 10 ns, 100 MHz

  logic clk;

  dcm_tb_if #(
      .BANKS(TB_BANKS),
      .ROW_W(TB_ROW_W),
      .COL_W(TB_COL_W),
      .PEND_DEPTH(TB_PEND_DEPTH),
      .TS_W(TB_TS_W),
      .CNT_W(TB_CNT_W)
  ) dut_if (
      .clk(clk)
  );

  ddr_cmd_monitor #(
      .BANKS(TB_BANKS),
      .ROW_W(TB_ROW_W),
      .COL_W(TB_COL_W),
      .PEND_DEPTH(TB_PEND_DEPTH),
      .TS_W(TB_TS_W),
      .CNT_W(TB_CNT_W)
  ) u_dut (
      .clk                  (clk),
      .rst_n                (dut_if.rst_n),
      .s_ddr_reset_n        (dut_if.s_ddr_reset_n),
      .s_ddr_cs_n           (dut_if.s_ddr_cs_n),
      .s_ddr_ras_n          (dut_if.s_ddr_ras_n),
      .s_ddr_cas_n          (dut_if.s_ddr_cas_n),
      .s_ddr_we_n           (dut_if.s_ddr_we_n),
      .s_ddr_ba             (dut_if.s_ddr_ba),
      .s_ddr_addr           (dut_if.s_ddr_addr),
      .s_ddr_wrdata_en      (dut_if.s_ddr_wrdata_en),
      .s_ddr_rddata_valid   (dut_if.s_ddr_rddata_valid),
      .cfg_valid            (dut_if.cfg_valid),
      .cfg_burst_len        (dut_if.cfg_burst_len),
      .cfg_read_lat         (dut_if.cfg_read_lat),
      .cfg_write_lat        (dut_if.cfg_write_lat),
      .clear_sticky         (dut_if.clear_sticky),
      .m_txn_valid          (dut_if.m_txn_valid),
      .m_txn_ready          (dut_if.m_txn_ready),
      .m_txn_outcome        (dut_if.m_txn_outcome),
      .m_txn_reason         (dut_if.m_txn_reason),
      .m_txn_dir            (dut_if.m_txn_dir),
      .m_txn_bank           (dut_if.m_txn_bank),
      .m_txn_row            (dut_if.m_txn_row),
      .m_txn_row_flag       (dut_if.m_txn_row_flag),
      .m_txn_col            (dut_if.m_txn_col),
      .m_txn_burst_len      (dut_if.m_txn_burst_len),
      .m_txn_burst_flag     (dut_if.m_txn_burst_flag),
      .m_txn_issue_ts       (dut_if.m_txn_issue_ts),
      .m_txn_end_ts         (dut_if.m_txn_end_ts),
      .err_pulse            (dut_if.err_pulse),
      .err_sticky           (dut_if.err_sticky),
      .illegal_cmd_count    (dut_if.illegal_cmd_count),
      .orphan_data_count    (dut_if.orphan_data_count),
      .overflow_count       (dut_if.overflow_count),
      .data_incomplete_count(dut_if.data_incomplete_count),
      .divergence_count     (dut_if.divergence_count),
      .completed_count      (dut_if.completed_count),
      .abandoned_count      (dut_if.abandoned_count),
      .unjudged_strobe_count(dut_if.unjudged_strobe_count),
      .first_err_valid      (dut_if.first_err_valid),
      .first_err_class      (dut_if.first_err_class),
      .first_err_bank       (dut_if.first_err_bank),
      .first_err_ts         (dut_if.first_err_ts),
      .consistency_err      (dut_if.consistency_err),
      .consistency_bank     (dut_if.consistency_bank),
      .mode_burst_len       (dut_if.mode_burst_len),
      .mode_read_lat        (dut_if.mode_read_lat),
      .mode_write_lat       (dut_if.mode_write_lat),
      .mode_res             (dut_if.mode_res),
      .cfg_change_pending   (dut_if.cfg_change_pending),
      .occupancy            (dut_if.occupancy)
  );

  initial begin
    clk = 1'b0;
    forever #(CLK_HALF) clk = ~clk;
  end

  // Fault injection, from the middle of a cycle to just after the next edge.
  // A bank forced CLOSED is forced in the bank table's state register, so it
  // stays CLOSED afterwards: the test keeps the command bus idle meanwhile,
  // as the model assumes. A bank's row is inverted only where the second
  // route reads the table, for that one cycle: the tracker's own checker
  // rightly fires on a row that changes without an ACTIVATE.
  logic [2*TB_BANKS-1:0] fault_state;
  logic [TB_BANKS*TB_ROW_W-1:0] fault_row;
  initial begin
    forever begin
      @(fault_req);
      @(negedge clk);
      fault_state = u_dut.u_bank_tracker.bank_state_reg;
      fault_row   = u_dut.u_bank_tracker.bank_row_reg;
      for (int bank = 0; bank < TB_BANKS; bank++) begin
        if (fault_closed_banks[bank]) fault_state[2*bank+:2] = STIM_BS_CLOSED;
        if (fault_row_banks[bank])
          fault_row[bank*TB_ROW_W+:TB_ROW_W] = ~fault_row[bank*TB_ROW_W+:TB_ROW_W];
      end
      if (fault_closed_banks != '0) force u_dut.u_bank_tracker.bank_state_reg = fault_state;
      if (fault_row_banks != '0) force u_dut.u_consistency.bank_row_flat = fault_row;
      fault_done++;
      @(posedge clk);
      #1;
      if (fault_closed_banks != '0) release u_dut.u_bank_tracker.bank_state_reg;
      if (fault_row_banks != '0) release u_dut.u_consistency.bank_row_flat;
    end
  end

  initial begin
    string       test_name;
    int unsigned seed;
    dcm_test     test;
    if (!$value$plusargs("test=%s", test_name)) test_name = "main_path";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    test = dcm_make_test(test_name, dut_if, seed);
    if (test == null) begin
      $display("TEST FAILED: %s seed=%0d unknown test name", test_name, seed);
      $fatal(1, "unknown test %s", test_name);
    end
    test.run();
  end
endmodule
