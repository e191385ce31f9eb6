// System case: ddr_cmd_monitor driven from its command pins, its report port
// wired onto ddr_frame_addr_seq's tap. Two frames written and two read, one
// write whose data beats never come (abandoned DATA_INCOMPLETE by the
// monitor) seen as LOST; every output of the sequence checker against the
// reference model fed from the tap, and the totals against both specifications.
module tb_dfs_system;
  import dfs_tb_pkg::*;

  localparam int CLK_HALF = 5;
  localparam int PEND_DEPTH = (TB_BANKS == 8) ? 4 : 8;
  localparam int WATCHDOG_CYCLES = 20000;
  // The monitor's configuration word: 8-beat bursts (four data cycles),
  // read latency 5, write latency 4.
  localparam logic [2:0] BL_CODE = 3'd3;
  localparam int BEATS = 8;
  localparam int DATA_CYCLES = 4;
  localparam int READ_LAT = 5;
  localparam int WRITE_LAT = 4;
  localparam int BURSTS_PER_FRAME = 8;
  localparam int FRAMES = 2;
  localparam int DROPPED = 5;  // the write burst whose data never comes
  localparam int SPACING = 8;  // cycles between column commands
  localparam int WRITE_BANK = 0;
  localparam int READ_BANK = 1;
  localparam logic [TB_ROW_W-1:0] WRITE_ROW = 16'h0123;
  localparam logic [TB_ROW_W-1:0] READ_ROW = 16'h0456;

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

  // Monitor pins.
  logic                            rst_n;
  logic                            ddr_reset_n;
  logic                            cs_n;
  logic                            ras_n;
  logic                            cas_n;
  logic                            we_n;
  logic [             TB_BA_W-1:0] ba;
  logic [            TB_ROW_W-1:0] addr;
  logic                            wrdata_en;
  logic                            rddata_valid;
  logic                            mon_clear;
  logic                            ready;
  logic [                     4:0] mon_pulse;
  logic [                     4:0] mon_sticky;
  logic [            TB_CNT_W-1:0] illegal_cmd_count;
  logic [            TB_CNT_W-1:0] orphan_data_count;
  logic [            TB_CNT_W-1:0] overflow_count;
  logic [            TB_CNT_W-1:0] data_incomplete_count;
  logic [            TB_CNT_W-1:0] divergence_count;
  logic [            TB_CNT_W-1:0] completed_count;
  logic [            TB_CNT_W-1:0] abandoned_count;
  logic [            TB_CNT_W-1:0] unjudged_strobe_count;
  // Monitor outputs the system case does not judge.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                            first_err_valid;
  logic [                     2:0] first_err_class;
  logic [             TB_BA_W-1:0] first_err_bank;
  logic [             TB_TS_W-1:0] first_err_ts;
  logic                            consistency_err;
  logic [             TB_BA_W-1:0] consistency_bank;
  logic [                     2:0] mode_burst_len;
  logic [                     3:0] mode_read_lat;
  logic [                     3:0] mode_write_lat;
  logic [                     1:0] mode_res;
  logic                            cfg_change_pending;
  logic [$clog2(PEND_DEPTH+1)-1:0] occupancy;
  /* verilator lint_on UNUSEDSIGNAL */

  ddr_cmd_monitor #(
      .BANKS     (TB_BANKS),
      .ROW_W     (TB_ROW_W),
      .COL_W     (TB_COL_W),
      .PEND_DEPTH(PEND_DEPTH),
      .TS_W      (TB_TS_W),
      .CNT_W     (TB_CNT_W)
  ) u_monitor (
      .clk                  (clk),
      .rst_n                (rst_n),
      .s_ddr_reset_n        (ddr_reset_n),
      .s_ddr_cs_n           (cs_n),
      .s_ddr_ras_n          (ras_n),
      .s_ddr_cas_n          (cas_n),
      .s_ddr_we_n           (we_n),
      .s_ddr_ba             (ba),
      .s_ddr_addr           (addr),
      .s_ddr_wrdata_en      (wrdata_en),
      .s_ddr_rddata_valid   (rddata_valid),
      .cfg_valid            (1'b1),
      .cfg_burst_len        (BL_CODE),
      .cfg_read_lat         (4'(READ_LAT)),
      .cfg_write_lat        (4'(WRITE_LAT)),
      .clear_sticky         (mon_clear),
      .m_txn_valid          (dut_if.s_txn_valid),
      .m_txn_ready          (ready),
      .m_txn_outcome        (dut_if.s_txn_outcome),
      .m_txn_reason         (dut_if.s_txn_reason),
      .m_txn_dir            (dut_if.s_txn_dir),
      .m_txn_bank           (dut_if.s_txn_bank),
      .m_txn_row            (dut_if.s_txn_row),
      .m_txn_row_flag       (dut_if.s_txn_row_flag),
      .m_txn_col            (dut_if.s_txn_col),
      .m_txn_burst_len      (dut_if.s_txn_burst_len),
      .m_txn_burst_flag     (dut_if.s_txn_burst_flag),
      .m_txn_issue_ts       (dut_if.s_txn_issue_ts),
      .m_txn_end_ts         (dut_if.s_txn_end_ts),
      .err_pulse            (mon_pulse),
      .err_sticky           (mon_sticky),
      .illegal_cmd_count    (illegal_cmd_count),
      .orphan_data_count    (orphan_data_count),
      .overflow_count       (overflow_count),
      .data_incomplete_count(data_incomplete_count),
      .divergence_count     (divergence_count),
      .completed_count      (completed_count),
      .abandoned_count      (abandoned_count),
      .unjudged_strobe_count(unjudged_strobe_count),
      .first_err_valid      (first_err_valid),
      .first_err_class      (first_err_class),
      .first_err_bank       (first_err_bank),
      .first_err_ts         (first_err_ts),
      .consistency_err      (consistency_err),
      .consistency_bank     (consistency_bank),
      .mode_burst_len       (mode_burst_len),
      .mode_read_lat        (mode_read_lat),
      .mode_write_lat       (mode_write_lat),
      .mode_res             (mode_res),
      .cfg_change_pending   (cfg_change_pending),
      .occupancy            (occupancy)
  );

  // The tap observes the consumer's ready; the sequence checker drives nothing back.
  assign dut_if.s_txn_ready = ready;
  assign dut_if.rst_n = rst_n;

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

  initial begin
    dut_if.cycle_no = 0;
    forever begin
      @(posedge clk);
      dut_if.cycle_no = dut_if.cycle_no + 1;
    end
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("TEST FAILED: tb_dfs_system watchdog after %0d cycles", WATCHDOG_CYCLES);
    $fatal(1, "watchdog");
  end

  int unsigned   seed;
  dfs_scoreboard sb;
  longint        checks = 0;
  longint        fails = 0;
  longint        n_reports;
  longint        n_report_abandoned;
  longint        n_report_incomplete;
  // Strobes planned per pin cycle.
  bit            wr_plan             [longint];
  bit            rd_plan             [longint];

  // Expected values are written as plain integers and compared at 64 bits.
  /* verilator lint_off WIDTHEXPAND */
  function automatic void expect_eq(string what, longint got, longint exp);
    checks++;
    if (got != exp) begin
      fails++;
      $display("CHECK FAILED %s: expected %0d (0x%0h) got %0d (0x%0h)", what, exp, exp, got, got);
    end
  endfunction

  // The linear beat address of bank, row and column, row-bank-column map.
  function automatic longint linear(int bank, longint row, longint col);
    return (row * TB_BANKS + longint'(bank)) * (longint'(1) << TB_COL_W) + col;
  endfunction

  // One command cycle: the command on the pins, the planned strobes, then NOP.
  task automatic tick();
    wrdata_en = wr_plan.exists(dut_if.cycle_no);
    rddata_valid = rd_plan.exists(dut_if.cycle_no);
    @(posedge clk);
    #1;
    cs_n = 1'b0;
    ras_n = 1'b1;
    cas_n = 1'b1;
    we_n = 1'b1;
    ba = '0;
    addr = '0;
    dut_if.cfg_apply = 1'b0;
    ready = $urandom_range(0, 3) != 0;
  endtask

  task automatic activate(logic [TB_BA_W-1:0] bank, logic [TB_ROW_W-1:0] row);
    ras_n = 1'b0;
    ba = bank;
    addr = row;
    tick();
  endtask

  task automatic column(bit write, logic [TB_BA_W-1:0] bank, logic [TB_COL_W-1:0] col,
                        bit with_data);
    longint first = dut_if.cycle_no + longint'(write ? WRITE_LAT : READ_LAT);
    cas_n = 1'b0;
    we_n = !write;
    ba = bank;
    addr = TB_ROW_W'(col);
    if (with_data)
      for (longint d = 0; d < DATA_CYCLES; d++)
        if (write) wr_plan[first+d] = 1;
        else rd_plan[first+d] = 1;
    tick();
  endtask

  // Reports as they are taken from the monitor's port, in the middle of each cycle.
  initial begin
    n_reports = 0;
    n_report_abandoned = 0;
    n_report_incomplete = 0;
    forever begin
      @(negedge clk);
      if (rst_n && dut_if.s_txn_valid && ready) begin
        n_reports++;
        if (dut_if.s_txn_outcome) n_report_abandoned++;
        if (dut_if.s_txn_outcome && dut_if.s_txn_reason == 4'd7) n_report_incomplete++;
      end
    end
  end

  initial begin
    longint base_w, base_r, n_cmds;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    sb = new(dut_if);
    fork
      sb.run();
    join_none
    rst_n = 1'b0;
    ddr_reset_n = 1'b1;
    cs_n = 1'b1;
    ras_n = 1'b1;
    cas_n = 1'b1;
    we_n = 1'b1;
    ba = '0;
    addr = '0;
    wrdata_en = 1'b0;
    rddata_valid = 1'b0;
    mon_clear = 1'b0;
    ready = 1'b1;
    dut_if.cfg_apply = 1'b0;
    dut_if.cfg_map = 1'b0;
    dut_if.cfg_enable = '0;
    dut_if.cfg_dir = '0;
    dut_if.cfg_base = '0;
    dut_if.cfg_frame_len = '0;
    dut_if.cfg_burst_len = '0;
    dut_if.clear_sticky = 1'b0;
    #1;
    repeat (5) tick();
    rst_n = 1'b1;
    repeat (5) tick();
    // The sequence checker: stream 0 writes the buffer in bank 0, stream 1
    // reads the one in bank 1, one frame of eight 8-beat bursts each.
    base_w = linear(WRITE_BANK, longint'(WRITE_ROW), 0);
    base_r = linear(READ_BANK, longint'(READ_ROW), 0);
    dut_if.cfg_apply = 1'b1;
    dut_if.cfg_map = TB_MAP_RBC;
    dut_if.cfg_enable[0] = 1'b1;
    dut_if.cfg_enable[1] = 1'b1;
    dut_if.cfg_dir[0] = TB_WRITE;
    dut_if.cfg_dir[1] = TB_READ;
    dut_if.cfg_base[0+:TB_ADDR_W] = TB_ADDR_W'(base_w);
    dut_if.cfg_base[TB_ADDR_W+:TB_ADDR_W] = TB_ADDR_W'(base_r);
    dut_if.cfg_frame_len[0+:TB_ADDR_W] = TB_ADDR_W'(BURSTS_PER_FRAME * BEATS);
    dut_if.cfg_frame_len[TB_ADDR_W+:TB_ADDR_W] = TB_ADDR_W'(BURSTS_PER_FRAME * BEATS);
    dut_if.cfg_burst_len[2:0] = BL_CODE;
    dut_if.cfg_burst_len[5:3] = BL_CODE;
    tick();
    // The monitor's mode is CONFIG from the fifth cycle after its reset;
    // wait well past it, then open both rows.
    repeat (30) tick();
    activate(TB_BA_W'(WRITE_BANK), WRITE_ROW);
    repeat (3) tick();
    activate(TB_BA_W'(READ_BANK), READ_ROW);
    repeat (3) tick();
    n_cmds = 0;
    for (int i = 0; i < FRAMES * BURSTS_PER_FRAME; i++) begin
      logic [TB_COL_W-1:0] col;
      col = TB_COL_W'((i % BURSTS_PER_FRAME) * BEATS);
      column(1, TB_BA_W'(WRITE_BANK), col, i != DROPPED);
      repeat (SPACING - 1) tick();
      column(0, TB_BA_W'(READ_BANK), col, 1);
      repeat (SPACING - 1) tick();
      n_cmds += 2;
    end
    ready = 1'b1;
    repeat (40) tick();
    begin
      dfs_outs_t o;
      o = sb.outs_at[dut_if.cycle_no-1];
      // From the monitor's specification: one report per column command,
      // the dropped write abandoned as DATA_INCOMPLETE, nothing else wrong.
      expect_eq("reports taken from the monitor", n_reports, n_cmds);
      expect_eq("abandoned reports", n_report_abandoned, 1);
      expect_eq("DATA_INCOMPLETE reports", n_report_incomplete, 1);
      expect_eq("monitor data_incomplete_count", longint'(data_incomplete_count), 1);
      expect_eq("monitor completed_count", longint'(completed_count), n_cmds - 1);
      expect_eq("monitor abandoned_count", longint'(abandoned_count), 1);
      expect_eq("monitor illegal_cmd_count", longint'(illegal_cmd_count), 0);
      expect_eq("monitor orphan_data_count", longint'(orphan_data_count), 0);
      expect_eq("monitor overflow_count", longint'(overflow_count), 0);
      expect_eq("monitor divergence_count", longint'(divergence_count), 0);
      expect_eq("monitor unjudged_strobe_count", longint'(unjudged_strobe_count), 0);
      expect_eq("monitor sticky flags: DATA_INCOMPLETE only", longint'(mon_sticky), 5'b01000);
      expect_eq("monitor pulses quiet at the end", longint'(mon_pulse), 0);
      // From the sequence checker's specification: the hole is one LOST at
      // the expected address, the walk goes on in order, both frames counted.
      expect_eq("transfers tapped", longint'(o.txn_count), n_cmds);
      expect_eq("transfers claimed", longint'(o.claimed_count), n_cmds);
      expect_eq("LOST", longint'(o.class_count[TB_C_LOST]), 1);
      expect_eq("JUMP", longint'(o.class_count[TB_C_JUMP]), 0);
      expect_eq("SHORT_FRAME", longint'(o.class_count[TB_C_SHORT]), 0);
      expect_eq("BURST", longint'(o.class_count[TB_C_BURST]), 0);
      expect_eq("UNPLACED", longint'(o.class_count[TB_C_UNPLACED]), 0);
      expect_eq("CONFIG", longint'(o.class_count[TB_C_CONFIG]), 0);
      expect_eq("write frames", longint'(o.stream_frames[0+:TB_CNT_W]), FRAMES);
      expect_eq("read frames", longint'(o.stream_frames[TB_CNT_W+:TB_CNT_W]), FRAMES);
      expect_eq("write position back at the base", longint'(o.stream_expect[0+:TB_ADDR_W]), base_w);
      expect_eq("read position back at the base", longint'(o.stream_expect[TB_ADDR_W+:TB_ADDR_W]),
                base_r);
      expect_eq("first error class", longint'(o.first_err_class), TB_C_LOST);
      expect_eq("first error stream", longint'(o.first_err_stream), 0);
      expect_eq("first error address", longint'(o.first_err_addr), base_w + DROPPED * BEATS);
      expect_eq("stream error flags", longint'(o.stream_err), 1);
      expect_eq("error address of the write stream", longint'(o.stream_err_addr[0+:TB_ADDR_W]),
                base_w + DROPPED * BEATS);
    end
    sb.print_summary();
    $display("tb_dfs_system: %0d column commands, %0d reports, %0d own checks, %0d failed", n_cmds,
             n_reports, checks, fails);
    if (sb.checks() == 0 || sb.mismatches() != 0 || sb.unchecked_groups(
            0
        ) != "" || fails != 0 || checks == 0) begin
      $display(
          "TEST FAILED: tb_dfs_system seed=%0d:%s %0d scoreboard mismatches, %0d checks failed",
          seed, sb.unchecked_groups(0), sb.mismatches(), fails);
      $fatal(1, "tb_dfs_system");
    end
    $display("TEST PASSED: tb_dfs_system seed=%0d checks=%0d", seed, sb.checks() + checks);
    $finish;
  end
  /* verilator lint_on WIDTHEXPAND */
endmodule
