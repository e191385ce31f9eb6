// Top-level bench of ddr_frame_addr_seq: clock, cycle counter, pin interface,
// the design, and the test named by +test=<name>, seeded by +seed=<N>.
module tb_ddr_frame_addr_seq;
  import dfs_tb_pkg::*;

  localparam int CLK_HALF = 5;  // a 10-unit period stands for 10 ns, 100 MHz
  // A run that has not ended by then is hung, whatever the test's own watchdog.
  localparam longint MAX_CYCLES = 400000;

  logic clk;

  dfs_tb_if #(
      .STREAMS(TB_STREAMS),
      .BANKS  (TB_BANKS),
      .ROW_W  (TB_ROW_W),
      .COL_W  (TB_COL_W),
      .TS_W   (TB_TS_W),
      .CNT_W  (TB_CNT_W)
  ) dut_if (
      .clk(clk)
  );

  ddr_frame_addr_seq #(
      .STREAMS(TB_STREAMS),
      .BANKS  (TB_BANKS),
      .ROW_W  (TB_ROW_W),
      .COL_W  (TB_COL_W),
      .TS_W   (TB_TS_W),
      .CNT_W  (TB_CNT_W)
  ) u_dut (
      .clk               (clk),
      .rst_n             (dut_if.rst_n),
      .s_txn_valid       (dut_if.s_txn_valid),
      .s_txn_ready       (dut_if.s_txn_ready),
      .s_txn_outcome     (dut_if.s_txn_outcome),
      .s_txn_reason      (dut_if.s_txn_reason),
      .s_txn_dir         (dut_if.s_txn_dir),
      .s_txn_bank        (dut_if.s_txn_bank),
      .s_txn_row         (dut_if.s_txn_row),
      .s_txn_row_flag    (dut_if.s_txn_row_flag),
      .s_txn_col         (dut_if.s_txn_col),
      .s_txn_burst_len   (dut_if.s_txn_burst_len),
      .s_txn_burst_flag  (dut_if.s_txn_burst_flag),
      .s_txn_issue_ts    (dut_if.s_txn_issue_ts),
      .s_txn_end_ts      (dut_if.s_txn_end_ts),
      .cfg_apply         (dut_if.cfg_apply),
      .cfg_map           (dut_if.cfg_map),
      .cfg_enable        (dut_if.cfg_enable),
      .cfg_dir           (dut_if.cfg_dir),
      .cfg_base          (dut_if.cfg_base),
      .cfg_frame_len     (dut_if.cfg_frame_len),
      .cfg_burst_len     (dut_if.cfg_burst_len),
      .clear_sticky      (dut_if.clear_sticky),
      .cfg_applied       (dut_if.cfg_applied),
      .stream_active     (dut_if.stream_active),
      .stream_cfg_err    (dut_if.stream_cfg_err),
      .stream_known      (dut_if.stream_known),
      .stream_expect     (dut_if.stream_expect),
      .stream_frames     (dut_if.stream_frames),
      .stream_err        (dut_if.stream_err),
      .stream_err_addr   (dut_if.stream_err_addr),
      .err_pulse         (dut_if.err_pulse),
      .err_sticky        (dut_if.err_sticky),
      .config_count      (dut_if.config_count),
      .jump_count        (dut_if.jump_count),
      .short_frame_count (dut_if.short_frame_count),
      .lost_count        (dut_if.lost_count),
      .burst_count       (dut_if.burst_count),
      .unplaced_count    (dut_if.unplaced_count),
      .txn_count         (dut_if.txn_count),
      .claimed_count     (dut_if.claimed_count),
      .first_err_valid   (dut_if.first_err_valid),
      .first_err_class   (dut_if.first_err_class),
      .first_err_stream  (dut_if.first_err_stream),
      .first_err_addr    (dut_if.first_err_addr),
      .first_err_issue_ts(dut_if.first_err_issue_ts),
      .first_err_end_ts  (dut_if.first_err_end_ts)
  );

  initial begin
    clk = 1'b0;
    forever #(CLK_HALF) clk = ~clk;
  end

  // Cycle n is ended by edge n.
  initial begin
    dut_if.cycle_no = 0;
    forever begin
      @(posedge clk);
      dut_if.cycle_no = dut_if.cycle_no + 1;
      if (dut_if.cycle_no > MAX_CYCLES) begin
        $display("TEST FAILED: watchdog: the run passed %0d cycles", MAX_CYCLES);
        $fatal(1, "watchdog");
      end
    end
  end

  initial begin
    string       test_name;
    int unsigned seed;
    dfs_test     test;
    if (!$value$plusargs("test=%s", test_name)) test_name = "clean_frames";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    test = dfs_make_test(test_name, dut_if, seed);
    if (test == null) begin
      $display("TEST FAILED: %s seed=%0d unknown test name", test_name, seed);
      $fatal(1, "unknown test %s", test_name);
    end
    test.run();
  end
endmodule
