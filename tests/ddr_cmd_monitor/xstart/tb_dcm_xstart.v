// X-start bench of ddr_cmd_monitor at the default set, run on its RTL (make test)
// and on its routed netlist (make xstart): every flop starts unknown, rst_n is
// held low with defined pins, then directed and seeded random traffic runs while
// every control output, and every field its flag qualifies, is checked for X or Z.
`timescale 1ns / 1ps
module tb_dcm_xstart;
  localparam CLK_HALF = 5;  // 10 ns, 100 MHz
  localparam RESET_CYCLES = 1;  // one edge, the shortest reset the specification allows
  localparam DIRECTED_CYCLES = 80;
  localparam RANDOM_CYCLES = 600;
  localparam RUN_CYCLES = RESET_CYCLES + DIRECTED_CYCLES + RANDOM_CYCLES;
  // Control outputs per cycle: valid, pulses, sticky flags, eight counters,
  // first-error and consistency flags, mode fields, pending, occupancy.
  localparam CONTROL_BITS = 1 + 5 + 5 + 8 * 16 + 1 + 1 + 3 + 4 + 4 + 2 + 1 + 4;
  localparam REPORT_BITS = 1 + 4 + 1 + 4 + 16 + 2 + 10 + 3 + 2 + 16 + 16;
  localparam CAPTURE_BITS = 3 + 4 + 16;

  reg clk;
  reg rst_n;
  reg s_ddr_reset_n;
  reg s_ddr_cs_n;
  reg s_ddr_ras_n;
  reg s_ddr_cas_n;
  reg s_ddr_we_n;
  reg [3:0] s_ddr_ba;
  reg [15:0] s_ddr_addr;
  reg s_ddr_wrdata_en;
  reg s_ddr_rddata_valid;
  reg cfg_valid;
  reg [2:0] cfg_burst_len;
  reg [3:0] cfg_read_lat;
  reg [3:0] cfg_write_lat;
  reg clear_sticky;
  reg m_txn_ready;
  wire m_txn_valid;
  wire m_txn_outcome;
  wire [3:0] m_txn_reason;
  wire m_txn_dir;
  wire [3:0] m_txn_bank;
  wire [15:0] m_txn_row;
  wire [1:0] m_txn_row_flag;
  wire [9:0] m_txn_col;
  wire [2:0] m_txn_burst_len;
  wire [1:0] m_txn_burst_flag;
  wire [15:0] m_txn_issue_ts;
  wire [15:0] m_txn_end_ts;
  wire [4:0] err_pulse;
  wire [4:0] err_sticky;
  wire [15:0] illegal_cmd_count;
  wire [15:0] orphan_data_count;
  wire [15:0] overflow_count;
  wire [15:0] data_incomplete_count;
  wire [15:0] divergence_count;
  wire [15:0] completed_count;
  wire [15:0] abandoned_count;
  wire [15:0] unjudged_strobe_count;
  wire first_err_valid;
  wire [2:0] first_err_class;
  wire [3:0] first_err_bank;
  wire [15:0] first_err_ts;
  wire consistency_err;
  wire [3:0] consistency_bank;
  wire [2:0] mode_burst_len;
  wire [3:0] mode_read_lat;
  wire [3:0] mode_write_lat;
  wire [1:0] mode_res;
  wire cfg_change_pending;
  wire [3:0] occupancy;

  ddr_cmd_monitor u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .s_ddr_reset_n        (s_ddr_reset_n),
      .s_ddr_cs_n           (s_ddr_cs_n),
      .s_ddr_ras_n          (s_ddr_ras_n),
      .s_ddr_cas_n          (s_ddr_cas_n),
      .s_ddr_we_n           (s_ddr_we_n),
      .s_ddr_ba             (s_ddr_ba),
      .s_ddr_addr           (s_ddr_addr),
      .s_ddr_wrdata_en      (s_ddr_wrdata_en),
      .s_ddr_rddata_valid   (s_ddr_rddata_valid),
      .cfg_valid            (cfg_valid),
      .cfg_burst_len        (cfg_burst_len),
      .cfg_read_lat         (cfg_read_lat),
      .cfg_write_lat        (cfg_write_lat),
      .clear_sticky         (clear_sticky),
      .m_txn_valid          (m_txn_valid),
      .m_txn_ready          (m_txn_ready),
      .m_txn_outcome        (m_txn_outcome),
      .m_txn_reason         (m_txn_reason),
      .m_txn_dir            (m_txn_dir),
      .m_txn_bank           (m_txn_bank),
      .m_txn_row            (m_txn_row),
      .m_txn_row_flag       (m_txn_row_flag),
      .m_txn_col            (m_txn_col),
      .m_txn_burst_len      (m_txn_burst_len),
      .m_txn_burst_flag     (m_txn_burst_flag),
      .m_txn_issue_ts       (m_txn_issue_ts),
      .m_txn_end_ts         (m_txn_end_ts),
      .err_pulse            (err_pulse),
      .err_sticky           (err_sticky),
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

  integer cycle;
  integer seed;
  integer checked_bits;
  integer checked_cycles;
  integer report_bits;
  integer capture_bits;
  integer unknown_bits;
  integer unknown_at_start;
  integer reports_seen;
  integer pulses_seen;
  integer failures;
  reg     start_count;  // counting the X start: nothing is reported

  initial begin
    clk = 1'b0;
    forever #(CLK_HALF) clk = ~clk;
  end

  // A run that stops early never reaches the verdict.
  initial begin
    #((RUN_CYCLES + 50) * 2 * CLK_HALF);
    $display("TEST FAILED: xstart watchdog after %0d cycles", RUN_CYCLES + 50);
    $finish;
  end

  // Counts the bits of a value that are X or Z; the first few are printed.
  task check_bits;
    input [8*24-1:0] what;
    input [63:0] value;
    input integer width;
    integer bit_index;
    begin
      for (bit_index = 0; bit_index < width; bit_index = bit_index + 1) begin
        if (value[bit_index] !== 1'b0 && value[bit_index] !== 1'b1) begin
          unknown_bits = unknown_bits + 1;
          if (failures < 20 && !start_count)
            $display(
                "[%0d] CHECK FAILED %0s bit %0d is %b", cycle, what, bit_index, value[bit_index]
            );
          failures = failures + 1;
        end
      end
    end
  endtask

  // Each value zero-extends into the 64-bit argument; only its own width is checked.
  /* verilator lint_off WIDTHEXPAND */
  task check_control;
    begin
      check_bits("m_txn_valid", m_txn_valid, 1);
      check_bits("err_pulse", err_pulse, 5);
      check_bits("err_sticky", err_sticky, 5);
      check_bits("illegal_cmd_count", illegal_cmd_count, 16);
      check_bits("orphan_data_count", orphan_data_count, 16);
      check_bits("overflow_count", overflow_count, 16);
      check_bits("data_incomplete_count", data_incomplete_count, 16);
      check_bits("divergence_count", divergence_count, 16);
      check_bits("completed_count", completed_count, 16);
      check_bits("abandoned_count", abandoned_count, 16);
      check_bits("unjudged_strobe_count", unjudged_strobe_count, 16);
      check_bits("first_err_valid", first_err_valid, 1);
      check_bits("consistency_err", consistency_err, 1);
      check_bits("mode_burst_len", mode_burst_len, 3);
      check_bits("mode_read_lat", mode_read_lat, 4);
      check_bits("mode_write_lat", mode_write_lat, 4);
      check_bits("mode_res", mode_res, 2);
      check_bits("cfg_change_pending", cfg_change_pending, 1);
      check_bits("occupancy", occupancy, 4);
      checked_bits   = checked_bits + CONTROL_BITS;
      checked_cycles = checked_cycles + 1;
      // A report on the pins, and a captured error, must be fully known.
      if (m_txn_valid === 1'b1) begin
        check_bits("m_txn_outcome", m_txn_outcome, 1);
        check_bits("m_txn_reason", m_txn_reason, 4);
        check_bits("m_txn_dir", m_txn_dir, 1);
        check_bits("m_txn_bank", m_txn_bank, 4);
        check_bits("m_txn_row", m_txn_row, 16);
        check_bits("m_txn_row_flag", m_txn_row_flag, 2);
        check_bits("m_txn_col", m_txn_col, 10);
        check_bits("m_txn_burst_len", m_txn_burst_len, 3);
        check_bits("m_txn_burst_flag", m_txn_burst_flag, 2);
        check_bits("m_txn_issue_ts", m_txn_issue_ts, 16);
        check_bits("m_txn_end_ts", m_txn_end_ts, 16);
        report_bits  = report_bits + REPORT_BITS;
        reports_seen = reports_seen + 1;
      end
      if (first_err_valid === 1'b1) begin
        check_bits("first_err_class", first_err_class, 3);
        check_bits("first_err_bank", first_err_bank, 4);
        check_bits("first_err_ts", first_err_ts, 16);
        capture_bits = capture_bits + CAPTURE_BITS;
      end
      if (consistency_err === 1'b1) begin
        check_bits("consistency_bank", consistency_bank, 4);
        capture_bits = capture_bits + 4;
      end
      if (err_pulse !== 5'd0 && ^err_pulse !== 1'bx) pulses_seen = pulses_seen + 1;
    end
  endtask
  /* verilator lint_on WIDTHEXPAND */

  task command;
    input [3:0] kind;  // {ras_n, cas_n, we_n} with cs_n low; 4'b1xxx deselects
    input [3:0] bank;
    input [15:0] addr;
    begin
      {s_ddr_cs_n, s_ddr_ras_n, s_ddr_cas_n, s_ddr_we_n} = kind;
      s_ddr_ba = bank;
      s_ddr_addr = addr;
    end
  endtask

  // One cycle: check what the last edge produced, then drive the next pins.
  task step;
    begin
      @(negedge clk);
      if (cycle > 0) check_control;
      command(4'b1111, 4'd0, 16'd0);
      s_ddr_wrdata_en    = 1'b0;
      s_ddr_rddata_valid = 1'b0;
      clear_sticky       = 1'b0;
      cycle              = cycle + 1;
    end
  endtask

  localparam CMD_ACT = 4'b0011, CMD_RD = 4'b0101, CMD_WR = 4'b0100, CMD_PRE = 4'b0010;
  localparam CMD_REF = 4'b0001, CMD_MRS = 4'b0000, CMD_RSV = 4'b0110;
  integer wait_cycles;
  reg [31:0] pick;

  initial begin
    cycle = 0;
    seed = 7;
    checked_bits = 0;
    checked_cycles = 0;
    report_bits = 0;
    capture_bits = 0;
    unknown_bits = 0;
    reports_seen = 0;
    pulses_seen = 0;
    failures = 0;
    rst_n = 1'b0;
    s_ddr_reset_n = 1'b1;
    command(4'b1111, 4'd0, 16'd0);
    s_ddr_wrdata_en = 1'b0;
    s_ddr_rddata_valid = 1'b0;
    cfg_valid = 1'b1;
    cfg_burst_len = 3'd1;
    cfg_read_lat = 4'd4;
    cfg_write_lat = 4'd3;
    clear_sticky = 1'b0;
    m_txn_ready = 1'b1;
    // Before the first edge every output flop is still unknown: the X start.
    #1;
    start_count = 1'b1;
    check_control;
    start_count = 1'b0;
    unknown_at_start = unknown_bits;
    unknown_bits = 0;
    failures = 0;
    checked_bits = 0;
    checked_cycles = 0;
    report_bits = 0;
    capture_bits = 0;
    reports_seen = 0;
    pulses_seen = 0;
    $display("[0] output bits unknown before the first edge: %0d of %0d", unknown_at_start,
             CONTROL_BITS);

    // Reset: checked from the cycle after the first reset edge on.
    repeat (RESET_CYCLES) step;
    rst_n = 1'b1;

    // Directed traffic: write and read on an open bank with data, a write
    // with its data missing, a read on a closed bank, an orphan strobe, a
    // reserved command, a mode write, a pin change, refresh and precharge-all.
    wait_cycles = 40;  // past the blind interval, so strobes are judged
    repeat (wait_cycles) step;
    command(CMD_ACT, 4'd1, 16'h1234);
    step;
    command(CMD_WR, 4'd1, 16'h0010);
    step;
    step;
    step;
    s_ddr_wrdata_en = 1'b1;  // write latency 3
    step;
    command(CMD_RD, 4'd1, 16'h0020);
    step;
    repeat (3) step;
    s_ddr_rddata_valid = 1'b1;  // read latency 4
    step;
    command(CMD_WR, 4'd1, 16'h0030);  // no data follows: DATA_INCOMPLETE
    step;
    repeat (4) step;
    command(CMD_PRE, 4'd1, 16'h0000);
    step;
    command(CMD_RD, 4'd1, 16'h0040);  // bank CLOSED
    step;
    s_ddr_rddata_valid = 1'b1;  // owned by nothing: ORPHAN_DATA
    step;
    command(CMD_RSV, 4'd0, 16'h0000);
    step;
    command(CMD_MRS, 4'd0, {5'd0, 4'd4, 4'd5, 3'd2});  // 4 beats, read 5, write 4
    step;
    cfg_read_lat = 4'd6;
    command(CMD_REF, 4'd0, 16'h0000);
    step;
    command(CMD_ACT, 4'd3, 16'h0777);
    step;
    command(CMD_PRE, 4'd0, 16'h0400);  // precharge-all
    step;
    while (cycle < RESET_CYCLES + DIRECTED_CYCLES - 1) step;
    $display(
        "[%0d] directed traffic: %0d complete, %0d abandoned, %0d illegal, %0d orphan, %0d incomplete, mode res %0d",
        cycle, completed_count, abandoned_count, illegal_cmd_count, orphan_data_count,
        data_incomplete_count, mode_res);
    clear_sticky = 1'b1;
    step;

    // Seeded random pins: commands, strobes, back-pressure, device resets and
    // configuration changes, all defined values.
    while (cycle < RUN_CYCLES) begin
      step;
      pick = $random(seed);
      command(pick[3:0], pick[7:4], pick[31:16]);
      s_ddr_wrdata_en = pick[10:8] == 3'd0;
      s_ddr_rddata_valid = pick[13:11] == 3'd0;
      m_txn_ready = pick[15:14] != 2'd0;
      pick = $random(seed);
      s_ddr_reset_n = pick[5:0] != 6'd0;
      clear_sticky = pick[10:6] == 5'd0;
      if (pick[16:11] == 6'd0)
        {cfg_valid, cfg_burst_len, cfg_read_lat, cfg_write_lat} = pick[28:17];
    end
    step;

    $display("xstart: %0d cycles checked, %0d control bits, %0d report bits, %0d capture bits",
             checked_cycles, checked_bits, report_bits, capture_bits);
    $display("xstart: %0d report cycles, %0d cycles with an error pulse, %0d unknown bits",
             reports_seen, pulses_seen, unknown_bits);
    if (unknown_at_start == 0) $display("TEST FAILED: no output was unknown before reset");
    else if (checked_cycles != RUN_CYCLES || checked_bits != RUN_CYCLES * CONTROL_BITS)
      $display("TEST FAILED: %0d cycles checked, %0d expected", checked_cycles, RUN_CYCLES);
    else if (reports_seen == 0 || pulses_seen == 0)
      $display("TEST FAILED: the traffic reached no report or error pulse");
    else if (unknown_bits != 0) $display("TEST FAILED: %0d output bits X or Z", unknown_bits);
    else $display("TEST PASSED: xstart checks=%0d", checked_bits + report_bits + capture_bits);
    $finish;
  end
endmodule
