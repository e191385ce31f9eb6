// System bench: ddr_cmd_monitor driven from its command pins, its report port
// wired onto ddr_frame_addr_seq's tap, running the case named by +case=<name>.
// Every output of the sequence checker is compared with the reference model fed
// from the tap; the reports and the totals are checked against both
// specifications.
module tb_dfs_system;
  import dfs_tb_pkg::*;

  localparam int CLK_HALF = 5;
  localparam int PEND_DEPTH = (TB_BANKS == 8) ? 4 : 8;
  localparam int WATCHDOG_CYCLES = 20000;
  // The monitor's mode, from its pins or from a mode write: 8-beat bursts
  // (four data cycles), read latency 5, write latency 4.
  localparam logic [2:0] BL_CODE = 3'd3;
  localparam int BEATS = 8;
  localparam int DATA_CYCLES = 4;
  localparam int READ_LAT = 5;
  localparam int WRITE_LAT = 4;
  localparam int BURSTS_PER_FRAME = 8;
  localparam int FRAMES = 2;
  localparam int DROPPED = 5;  // frames_and_lost: the write burst whose data never comes
  localparam int SPACING = 8;  // cycles between column commands
  localparam int WRITE_BANK = 0;
  localparam int READ_BANK = 1;
  localparam logic [TB_ROW_W-1:0] WRITE_ROW = 16'h0123;
  localparam logic [TB_ROW_W-1:0] READ_ROW = 16'h0456;
  localparam logic [TB_ROW_W-1:0] NEXT_ROW = WRITE_ROW + 16'd1;
  // stalled_consumer: a burst every STALL_PERIOD cycles, back-to-back data, so
  // a report kept by one stall can meet the next completion when it goes out.
  localparam int STALL_BURSTS_PER_FRAME = 32;
  localparam int STALL_PERIOD = DATA_CYCLES;
  localparam int STALL_MAX = STALL_PERIOD + 1;
  // Ready cycles after a spell, enough for every kept report to drain.
  localparam int STALL_GUARD = 2 * STALL_PERIOD + 2;
  localparam int STALL_START_ODDS = 150;  // one spell start in this many cycles
  // The monitor's encodings (its specification's tables).
  localparam logic [3:0] REASON_NONE = 4'd0;
  localparam logic [3:0] REASON_DATA_INCOMPLETE = 4'd7;
  localparam logic [3:0] REASON_UNFRAMED = 4'd8;
  localparam logic [1:0] MON_RES_UNKNOWN = 2'd0;
  localparam logic [1:0] MON_RES_KNOWN = 2'd1;
  localparam logic [1:0] MON_RES_CONFIG = 2'd2;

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
  logic                            mon_rst_n;
  logic                            seq_rst_n;
  logic                            ddr_reset_n;
  logic                            cs_n;
  logic                            ras_n;
  logic                            cas_n;
  logic                            we_n;
  logic [             TB_BA_W-1:0] ba;
  logic [            TB_ROW_W-1:0] addr;
  logic                            wrdata_en;
  logic                            rddata_valid;
  logic                            cfg_valid;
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
  logic                            first_err_valid;
  logic [                     2:0] mode_burst_len;
  logic [                     3:0] mode_read_lat;
  logic [                     3:0] mode_write_lat;
  logic [                     1:0] mode_res;
  // Monitor outputs the system cases do not judge.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [                     2:0] first_err_class;
  logic [             TB_BA_W-1:0] first_err_bank;
  logic [             TB_TS_W-1:0] first_err_ts;
  logic                            consistency_err;
  logic [             TB_BA_W-1:0] consistency_bank;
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
      .rst_n                (mon_rst_n),
      .s_ddr_reset_n        (ddr_reset_n),
      .s_ddr_cs_n           (cs_n),
      .s_ddr_ras_n          (ras_n),
      .s_ddr_cas_n          (cas_n),
      .s_ddr_we_n           (we_n),
      .s_ddr_ba             (ba),
      .s_ddr_addr           (addr),
      .s_ddr_wrdata_en      (wrdata_en),
      .s_ddr_rddata_valid   (rddata_valid),
      .cfg_valid            (cfg_valid),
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

  // The tap observes the consumer's ready; the sequence checker drives nothing
  // back. It has its own reset, so the monitor can be reset under it.
  assign dut_if.s_txn_ready = ready;
  assign dut_if.rst_n = seq_rst_n;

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

  // A report as the tap took it: the cycle it was first offered, the cycle at
  // whose ending edge it transferred, and its fields.
  typedef struct {
    longint              offered;
    longint              taken;
    logic                outcome;
    logic [3:0]          reason;
    logic                dir;
    logic [TB_BA_W-1:0]  bank;
    logic [TB_ROW_W-1:0] row;
    logic [1:0]          row_flag;
    logic [TB_COL_W-1:0] col;
    logic [2:0]          burst_len;
    logic [1:0]          burst_flag;
    logic [TB_TS_W-1:0]  issue_ts;
    logic [TB_TS_W-1:0]  end_ts;
  } report_t;

  // A column command as the bench put it on the pins; last_beat is the pin
  // cycle of its last data strobe, -1 when its data never comes.
  typedef struct {
    bit                  write;
    int                  bank;
    logic [TB_ROW_W-1:0] row;
    logic [TB_COL_W-1:0] col;
    longint              last_beat;
  } issued_t;

  // How the consumer drives ready after each edge: at random, high three
  // cycles in four (frames_and_lost), or low exactly in the planned cycles.
  typedef enum {
    READY_RANDOM,
    READY_PLANNED
  } ready_policy_t;

  string                        case_name;
  int unsigned                  seed;
  dfs_scoreboard                sb;
  longint                       checks = 0;
  longint                       fails = 0;
  ready_policy_t                ready_policy = READY_RANDOM;
  report_t                      taken                       [$];
  issued_t                      issued                      [$];
  logic          [TB_ROW_W-1:0] open_row                    [int];
  // Strobes planned per pin cycle, and the cycles the consumer stalls.
  bit                           wr_plan                     [longint];
  bit                           rd_plan                     [longint];
  bit                           stall_plan                  [longint];

  // Expected values are written as plain integers and compared at 64 bits.
  /* verilator lint_off WIDTHEXPAND */
  function automatic void expect_eq(string what, longint got, longint exp);
    checks++;
    if (got != exp) begin
      fails++;
      $display("CHECK FAILED %s: expected %0d (0x%0h) got %0d (0x%0h)", what, exp, exp, got, got);
    end
  endfunction

  function automatic void expect_true(string what, bit cond);
    checks++;
    if (!cond) begin
      fails++;
      $display("CHECK FAILED %s", what);
    end
  endfunction

  // The monitor raised no error class: every error counter but the unjudged
  // strobes (which a case states itself), the sticky flags and the capture.
  function automatic void expect_monitor_quiet();
    expect_eq("monitor illegal_cmd_count", longint'(illegal_cmd_count), 0);
    expect_eq("monitor orphan_data_count", longint'(orphan_data_count), 0);
    expect_eq("monitor overflow_count", longint'(overflow_count), 0);
    expect_eq("monitor data_incomplete_count", longint'(data_incomplete_count), 0);
    expect_eq("monitor divergence_count", longint'(divergence_count), 0);
    expect_eq("monitor sticky flags", longint'(mon_sticky), 0);
    expect_eq("monitor first error", longint'(first_err_valid), 0);
  endfunction

  // The sequence checker raised no class on any stream.
  function automatic void expect_sequence_quiet(dfs_outs_t o);
    expect_eq("JUMP", longint'(o.class_count[TB_C_JUMP]), 0);
    expect_eq("SHORT_FRAME", longint'(o.class_count[TB_C_SHORT]), 0);
    expect_eq("LOST", longint'(o.class_count[TB_C_LOST]), 0);
    expect_eq("BURST", longint'(o.class_count[TB_C_BURST]), 0);
    expect_eq("UNPLACED", longint'(o.class_count[TB_C_UNPLACED]), 0);
    expect_eq("CONFIG", longint'(o.class_count[TB_C_CONFIG]), 0);
    expect_eq("sticky flags", longint'(o.err_sticky), 0);
    expect_eq("first error", longint'(o.first_err_valid), 0);
    expect_eq("stream error flags", longint'(o.stream_err), 0);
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
    if (ready_policy == READY_RANDOM) ready = $urandom_range(0, 3) != 0;
    else ready = !stall_plan.exists(dut_if.cycle_no);
  endtask

  task automatic activate(logic [TB_BA_W-1:0] bank, logic [TB_ROW_W-1:0] row);
    ras_n = 1'b0;
    ba = bank;
    addr = row;
    open_row[int'(bank)] = row;
    tick();
  endtask

  task automatic precharge(logic [TB_BA_W-1:0] bank);
    ras_n = 1'b0;
    we_n = 1'b0;
    ba = bank;
    addr = '0;  // addr[10] low: this bank only
    open_row.delete(int'(bank));
    tick();
  endtask

  // A write of mode register 0 with the monitor's field layout.
  task automatic mode_write(logic [2:0] code, logic [3:0] read_lat, logic [3:0] write_lat);
    ras_n = 1'b0;
    cas_n = 1'b0;
    we_n = 1'b0;
    ba = '0;
    addr = TB_ROW_W'({write_lat, read_lat, code});
    tick();
  endtask

  task automatic column(bit write, logic [TB_BA_W-1:0] bank, logic [TB_COL_W-1:0] col,
                        bit with_data);
    longint  first = dut_if.cycle_no + longint'(write ? WRITE_LAT : READ_LAT);
    issued_t cmd;
    cmd.write = write;
    cmd.bank = int'(bank);
    cmd.row = open_row.exists(int'(bank)) ? open_row[int'(bank)] : '0;
    cmd.col = col;
    cmd.last_beat = with_data ? first + DATA_CYCLES - 1 : -1;
    issued.push_back(cmd);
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

  // Reports as they are taken from the monitor's port, in the middle of each
  // cycle: a transfer is valid and ready together while the sequence checker
  // is out of reset, whatever the monitor's reset does to the offer.
  bit     offer_open = 0;
  longint offer_start = 0;
  initial begin
    forever begin
      @(negedge clk);
      if (seq_rst_n && dut_if.s_txn_valid) begin
        if (!offer_open) begin
          offer_open  = 1;
          offer_start = dut_if.cycle_no;
        end
        if (ready) begin
          report_t r;
          r.offered = offer_start;
          r.taken = dut_if.cycle_no;
          r.outcome = dut_if.s_txn_outcome;
          r.reason = dut_if.s_txn_reason;
          r.dir = dut_if.s_txn_dir;
          r.bank = dut_if.s_txn_bank;
          r.row = dut_if.s_txn_row;
          r.row_flag = dut_if.s_txn_row_flag;
          r.col = dut_if.s_txn_col;
          r.burst_len = dut_if.s_txn_burst_len;
          r.burst_flag = dut_if.s_txn_burst_flag;
          r.issue_ts = dut_if.s_txn_issue_ts;
          r.end_ts = dut_if.s_txn_end_ts;
          taken.push_back(r);
          offer_open = 0;
        end
      end else offer_open = 0;
    end
  end

  // A report against the command it publishes, with the outcome, reason and
  // resolutions the monitor's specification gives it.
  function automatic void expect_report(string what, report_t r, issued_t cmd, bit outcome,
                                        logic [3:0] reason, logic [2:0] burst_len,
                                        logic [1:0] burst_flag);
    string at = $sformatf("%s (taken in cycle %0d)", what, r.taken);
    expect_eq({at, " direction"}, longint'(r.dir), longint'(cmd.write));
    expect_eq({at, " bank"}, longint'(r.bank), longint'(cmd.bank));
    expect_eq({at, " column"}, longint'(r.col), longint'(cmd.col));
    expect_eq({at, " row"}, longint'(r.row), longint'(cmd.row));
    expect_eq({at, " row flag KNOWN"}, longint'(r.row_flag), longint'(TB_RES_KNOWN));
    expect_eq({at, " outcome"}, longint'(r.outcome), longint'(outcome));
    expect_eq({at, " reason"}, longint'(r.reason), longint'(reason));
    expect_eq({at, " burst code"}, longint'(r.burst_len), longint'(burst_len));
    expect_eq({at, " burst flag"}, longint'(r.burst_flag), longint'(burst_flag));
  endfunction

  // The first cycle in which the sequence checker pulsed any class, for the log.
  function automatic void print_first_pulse();
    foreach (sb.outs_at[c]) begin
      if (sb.outs_at[c].err_pulse != 0) begin
        $display("first sequence-checker pulse in cycle %0d: err_pulse 0x%0h", c,
                 sb.outs_at[c].err_pulse);
        return;
      end
    end
  endfunction

  // Both resets held for five cycles with the pins idle, then released.
  task automatic reset_both();
    repeat (5) tick();
    mon_rst_n = 1'b1;
    seq_rst_n = 1'b1;
    repeat (5) tick();
  endtask

  // One stream of the sequence checker's configuration inputs.
  task automatic set_stream(int stream, bit enable, bit dir, logic [TB_ADDR_W-1:0] base,
                            logic [TB_ADDR_W-1:0] frame_len);
    dut_if.cfg_enable[stream] = enable;
    dut_if.cfg_dir[stream] = dir;
    dut_if.cfg_base[stream*TB_ADDR_W+:TB_ADDR_W] = base;
    dut_if.cfg_frame_len[stream*TB_ADDR_W+:TB_ADDR_W] = frame_len;
    dut_if.cfg_burst_len[stream*3+:3] = BL_CODE;
  endtask

  // frames_and_lost: two frames written and two read, one write whose data
  // beats never come (abandoned DATA_INCOMPLETE by the monitor) seen as LOST.
  task automatic run_frames_and_lost();
    longint base_w, base_r, n_cmds;
    longint n_reports, n_report_abandoned, n_report_incomplete;
    reset_both();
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
    n_reports = taken.size();
    n_report_abandoned = 0;
    n_report_incomplete = 0;
    foreach (taken[i]) begin
      if (taken[i].outcome) n_report_abandoned++;
      if (taken[i].outcome && taken[i].reason == REASON_DATA_INCOMPLETE) n_report_incomplete++;
    end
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
    $display("tb_dfs_system: %0d column commands, %0d reports", n_cmds, n_reports);
  endtask

  // The consumer's stalls over one walk of n bursts whose first column command
  // is on the pins in cycle walk_start: random spells of 1 to STALL_MAX cycles
  // (one start in STALL_START_ODDS cycles, STALL_GUARD ready cycles after
  // each), and once per walk the worst case those bounds allow: two spells of
  // STALL_MAX cycles one ready cycle apart, the first from a report's first
  // offer. The report kept by the first spell goes out as the second spell
  // keeps the next, and that one goes out in the cycle the one after it
  // completes. Returns the number of stalled cycles.
  function automatic longint plan_stalls(longint walk_start, int n_bursts, int latency);
    // First offer of burst i without a stall: two cycles after its last beat.
    longint first_offer = walk_start + latency + DATA_CYCLES - 1 + 2;
    longint walk_end = walk_start + longint'(n_bursts) * STALL_PERIOD + latency + DATA_CYCLES + 2;
    int     pair_burst = $urandom_range(4, n_bursts - 6);
    longint pair_start = first_offer + longint'(pair_burst) * STALL_PERIOD;
    longint pair_end = pair_start + 2 * STALL_MAX;  // last stalled cycle of the pair
    longint stalled = 0;
    longint c = walk_start;
    for (int k = 0; k < STALL_MAX; k++) begin
      stall_plan[pair_start+k] = 1;
      stall_plan[pair_start+STALL_MAX+1+k] = 1;
    end
    stalled += 2 * STALL_MAX;
    while (c < walk_end) begin
      if (c + STALL_MAX + STALL_GUARD >= pair_start && c <= pair_end + STALL_GUARD) c++;
      else if ($urandom_range(1, STALL_START_ODDS) == 1) begin
        int len = $urandom_range(1, STALL_MAX);
        for (int k = 0; k < len; k++) stall_plan[c+k] = 1;
        stalled += len;
        c += len + STALL_GUARD;
      end else c++;
    end
    $display("stalled_consumer: walk from cycle %0d, stall pair from cycle %0d (burst %0d)",
             walk_start, pair_start, pair_burst);
    return stalled;
  endfunction

  // One walk of the stalled case: FRAMES frames of bursts on the open row of
  // WRITE_BANK, one every STALL_PERIOD cycles. Returns its stalled cycles and
  // its length in cycles.
  task automatic stalled_walk(bit write, output longint stalled, output longint cycles);
    int n_bursts = FRAMES * STALL_BURSTS_PER_FRAME;
    longint walk_start = dut_if.cycle_no;
    stalled = plan_stalls(walk_start, n_bursts, write ? WRITE_LAT : READ_LAT);
    for (int i = 0; i < n_bursts; i++) begin
      column(write, TB_BA_W'(WRITE_BANK), TB_COL_W'((i % STALL_BURSTS_PER_FRAME) * BEATS), 1);
      repeat (STALL_PERIOD - 1) tick();
    end
    cycles = dut_if.cycle_no - walk_start;
  endtask

  // stalled_consumer: the monitor configured by its pins (CONFIG mode); a
  // raster walk of FRAMES frames written on one row, then the read of them,
  // a burst every STALL_PERIOD cycles, while the consumer stalls in short
  // spells. The reports go out in the order the bursts finished, so the
  // sequence checker sees the walk in raster order.
  task automatic run_stalled_consumer();
    longint base, n_cmds, stalled[2], cycles[2];
    logic [TB_ADDR_W-1:0] frame_len;
    int n_kept[2], n_contested[2];
    dfs_outs_t o;
    ready_policy = READY_PLANNED;
    reset_both();
    // The write walk: stream 0 only. Two enabled streams may not overlap, so
    // the read of the same buffer is judged under a second configuration.
    base = linear(WRITE_BANK, longint'(WRITE_ROW), 0);
    frame_len = TB_ADDR_W'(STALL_BURSTS_PER_FRAME * BEATS);
    dut_if.cfg_map = TB_MAP_RBC;
    set_stream(0, 1'b1, TB_WRITE, TB_ADDR_W'(base), frame_len);
    set_stream(1, 1'b0, TB_READ, TB_ADDR_W'(base), frame_len);
    dut_if.cfg_apply = 1'b1;
    tick();
    // The monitor's mode is CONFIG from the fifth cycle after its reset.
    repeat (30) tick();
    activate(TB_BA_W'(WRITE_BANK), WRITE_ROW);
    repeat (3) tick();
    stalled_walk(1'b1, stalled[1], cycles[1]);
    repeat (40) tick();
    o = sb.outs_at[dut_if.cycle_no-1];
    expect_eq("write frames before the read's apply", longint'(o.stream_frames[0+:TB_CNT_W]),
              FRAMES);
    expect_eq("write position back at the base", longint'(o.stream_expect[0+:TB_ADDR_W]), base);
    expect_eq("write position known", longint'(o.stream_known[0]), 1);
    // The read walk: stream 1 reads the buffer just written.
    set_stream(0, 1'b0, TB_WRITE, TB_ADDR_W'(base), frame_len);
    set_stream(1, 1'b1, TB_READ, TB_ADDR_W'(base), frame_len);
    dut_if.cfg_apply = 1'b1;
    tick();
    repeat (5) tick();
    stalled_walk(1'b0, stalled[0], cycles[0]);
    repeat (40) tick();
    n_cmds = issued.size();
    // From the monitor's specification: every burst reported complete, in the
    // order the bursts finished (here the order of their column commands),
    // never before the second cycle after its last beat.
    n_kept = '{0, 0};
    n_contested = '{0, 0};
    expect_eq("reports taken from the monitor", taken.size(), n_cmds);
    foreach (taken[i]) begin
      if (i >= n_cmds) break;
      expect_report($sformatf("report %0d", i), taken[i], issued[i], 1'b0, REASON_NONE, BL_CODE,
                    MON_RES_CONFIG);
      expect_true($sformatf(
                  "report %0d offered in cycle %0d, before its last beat %0d + 2",
                  i,
                  taken[i].offered,
                  issued[i].last_beat
                  ), taken[i].offered >= issued[i].last_beat + 2);
      if (taken[i].offered > issued[i].last_beat + 2) begin
        // Kept by a stall. Contested when another burst finished in the
        // cycle it was loaded, the case where the old selection went wrong.
        n_kept[issued[i].write]++;
        foreach (issued[j])
        if (j != i && issued[j].last_beat == taken[i].offered - 2) n_contested[issued[i].write]++;
      end
    end
    o = sb.outs_at[dut_if.cycle_no-1];
    expect_eq("monitor completed_count", longint'(completed_count), n_cmds);
    expect_eq("monitor abandoned_count", longint'(abandoned_count), 0);
    expect_monitor_quiet();
    expect_eq("monitor unjudged_strobe_count", longint'(unjudged_strobe_count), 0);
    expect_eq("monitor mode resolution CONFIG", longint'(mode_res), longint'(MON_RES_CONFIG));
    // From the sequence checker's specification: both walks in raster order,
    // every frame counted, nothing raised.
    expect_eq("transfers tapped", longint'(o.txn_count), n_cmds);
    expect_eq("transfers claimed", longint'(o.claimed_count), n_cmds);
    expect_sequence_quiet(o);
    expect_eq("read frames", longint'(o.stream_frames[TB_CNT_W+:TB_CNT_W]), FRAMES);
    expect_eq("read position back at the base", longint'(o.stream_expect[TB_ADDR_W+:TB_ADDR_W]),
              base);
    // The stimulus did what the case is for: stalls that kept reports, and in
    // each walk a kept report loaded as the next burst finished.
    for (int dir = 1; dir >= 0; dir--) begin
      string walk = (dir != 0) ? "write walk" : "read walk";
      expect_true({walk, ": reports kept by a stall"}, n_kept[dir] > 0);
      expect_true({walk, ": a kept report loaded as the next burst finished"},
                  n_contested[dir] > 0);
      $display(
          "stalled_consumer %s: %0d of %0d cycles stalled (%0d.%0d%%), %0d kept, %0d contested",
          walk, stalled[dir], cycles[dir], stalled[dir] * 100 / cycles[dir],
          (stalled[dir] * 1000 / cycles[dir]) % 10, n_kept[dir], n_contested[dir]);
    end
    print_first_pulse();
    $display("tb_dfs_system: %0d column commands, %0d reports", n_cmds, taken.size());
  endtask

  // reset_without_mode_pins: the monitor with cfg_valid low takes its mode from
  // a mode write; a raster walk of writes on one row; the monitor alone reset
  // for one cycle mid-walk, so its mode is UNKNOWN again; PRECHARGE, ACTIVATE
  // of the next row and two frames of writes with all their data, which the
  // monitor publishes abandoned UNFRAMED with the row known. The sequence
  // checker, not reset, claims them on the next row's stream and raises nothing.
  task automatic run_reset_without_mode_pins();
    longint base0, reset_cycle, n_pre, n_unjudged;
    logic [TB_ADDR_W-1:0] base1, frame_len;
    int reset_burst, reset_offset, n_before, n_after, n_post_cmds;
    dfs_outs_t o;
    ready_policy = READY_PLANNED;  // nothing planned: the consumer is always ready
    cfg_valid = 1'b0;
    reset_both();
    base0 = linear(WRITE_BANK, longint'(WRITE_ROW), 0);
    base1 = TB_ADDR_W'(linear(WRITE_BANK, longint'(NEXT_ROW), 0));
    frame_len = TB_ADDR_W'(BURSTS_PER_FRAME * BEATS);
    dut_if.cfg_map = TB_MAP_RBC;
    set_stream(0, 1'b1, TB_WRITE, TB_ADDR_W'(base0), frame_len);
    set_stream(1, 1'b1, TB_WRITE, base1, frame_len);
    dut_if.cfg_apply = 1'b1;
    tick();
    repeat (30) tick();
    expect_eq("monitor mode UNKNOWN without valid pins", longint'(mode_res),
              longint'(MON_RES_UNKNOWN));
    mode_write(BL_CODE, 4'(READ_LAT), 4'(WRITE_LAT));
    // Past the blind interval that follows the mode leaving UNKNOWN.
    repeat (30) tick();
    expect_eq("monitor mode KNOWN after the mode write", longint'(mode_res),
              longint'(MON_RES_KNOWN));
    expect_eq("monitor mode burst code", longint'(mode_burst_len), longint'(BL_CODE));
    expect_eq("monitor mode read latency", longint'(mode_read_lat), READ_LAT);
    expect_eq("monitor mode write latency", longint'(mode_write_lat), WRITE_LAT);
    activate(TB_BA_W'(WRITE_BANK), WRITE_ROW);
    repeat (3) tick();
    // The reset lands in the second frame, anywhere from the command of the
    // burst reset_burst to the cycle after its last beat.
    reset_burst  = $urandom_range(BURSTS_PER_FRAME + 1, 2 * BURSTS_PER_FRAME - 2);
    reset_offset = $urandom_range(0, SPACING - 1);
    for (int i = 0; i <= reset_burst; i++) begin
      column(1, TB_BA_W'(WRITE_BANK), TB_COL_W'((i % BURSTS_PER_FRAME) * BEATS), 1);
      if (i < reset_burst) repeat (SPACING - 1) tick();
    end
    repeat (reset_offset) tick();
    expect_eq("monitor sticky flags before its reset", longint'(mon_sticky), 0);
    expect_eq("monitor overflow_count before its reset", longint'(overflow_count), 0);
    mon_rst_n   = 1'b0;
    reset_cycle = dut_if.cycle_no;
    tick();
    mon_rst_n = 1'b1;
    $display("reset_without_mode_pins: monitor reset in cycle %0d, %0d cycles after burst %0d",
             reset_cycle, reset_offset + 1, reset_burst);
    // Let the interrupted burst's strobes pass, then the next row.
    repeat (SPACING) tick();
    precharge(TB_BA_W'(WRITE_BANK));
    repeat (3) tick();
    activate(TB_BA_W'(WRITE_BANK), NEXT_ROW);
    repeat (3) tick();
    n_post_cmds = FRAMES * BURSTS_PER_FRAME;
    for (int i = 0; i < n_post_cmds; i++) begin
      column(1, TB_BA_W'(WRITE_BANK), TB_COL_W'((i % BURSTS_PER_FRAME) * BEATS), 1);
      repeat (SPACING - 1) tick();
    end
    repeat (40) tick();
    // From the monitor's specification: with the consumer always ready, a burst
    // is reported two cycles after its last beat, so those whose last beat is
    // up to two cycles before the reset cycle were taken; the others vanish
    // with the reset. Strobes on the pins from the reset cycle on are unowned
    // and, with the mode UNKNOWN, unjudged.
    n_pre = 0;
    for (int i = 0; i <= reset_burst; i++) if (issued[i].last_beat <= reset_cycle - 2) n_pre++;
    n_unjudged = 0;
    foreach (wr_plan[c]) if (c >= reset_cycle) n_unjudged++;
    n_before = 0;
    n_after  = 0;
    foreach (taken[i]) begin
      if (taken[i].taken <= reset_cycle) begin
        if (n_before < n_pre)
          expect_report($sformatf("first-row report %0d", n_before), taken[i], issued[n_before],
                        1'b0, REASON_NONE, BL_CODE, MON_RES_KNOWN);
        n_before++;
      end else begin
        if (n_after < n_post_cmds) begin
          report_t r = taken[i];
          expect_report($sformatf("next-row report %0d", n_after), r, issued[reset_burst+1+n_after],
                        1'b1, REASON_UNFRAMED, 3'd0, MON_RES_UNKNOWN);
          expect_eq($sformatf("next-row report %0d end stamp = issue stamp", n_after),
                    longint'(r.end_ts), longint'(r.issue_ts));
        end
        n_after++;
      end
    end
    expect_eq("first-row reports taken before the reset", n_before, n_pre);
    expect_eq("next-row reports taken after the reset", n_after, n_post_cmds);
    expect_eq("monitor completed_count since its reset", longint'(completed_count), 0);
    expect_eq("monitor abandoned_count since its reset", longint'(abandoned_count), n_post_cmds);
    expect_monitor_quiet();
    expect_eq("monitor unjudged_strobe_count", longint'(unjudged_strobe_count), n_unjudged);
    expect_eq("monitor mode UNKNOWN after its reset", longint'(mode_res),
              longint'(MON_RES_UNKNOWN));
    // From the sequence checker's specification: the first row's walk in
    // order up to the reset; the unframed writes claimed by the next row's
    // stream, counted, raising nothing, the position never anchored.
    o = sb.outs_at[dut_if.cycle_no-1];
    expect_eq("transfers tapped", longint'(o.txn_count), n_pre + n_post_cmds);
    expect_eq("transfers claimed", longint'(o.claimed_count), n_pre + n_post_cmds);
    expect_sequence_quiet(o);
    expect_eq("first-row stream known", longint'(o.stream_known[0]), 1);
    expect_eq("first-row frames", longint'(o.stream_frames[0+:TB_CNT_W]), n_pre / BURSTS_PER_FRAME);
    expect_eq("first-row position", longint'(o.stream_expect[0+:TB_ADDR_W]),
              base0 + (n_pre % BURSTS_PER_FRAME) * BEATS);
    expect_eq("next-row stream not anchored", longint'(o.stream_known[1]), 0);
    expect_eq("next-row frames", longint'(o.stream_frames[TB_CNT_W+:TB_CNT_W]), 0);
    expect_eq("next-row position", longint'(o.stream_expect[TB_ADDR_W+:TB_ADDR_W]), 0);
    print_first_pulse();
    $display("tb_dfs_system: %0d column commands, %0d reports", issued.size(), taken.size());
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("case=%s", case_name)) case_name = "";
    void'($urandom(seed));
    sb = new(dut_if);
    fork
      sb.run();
    join_none
    mon_rst_n = 1'b0;
    seq_rst_n = 1'b0;
    ddr_reset_n = 1'b1;
    cs_n = 1'b1;
    ras_n = 1'b1;
    cas_n = 1'b1;
    we_n = 1'b1;
    ba = '0;
    addr = '0;
    wrdata_en = 1'b0;
    rddata_valid = 1'b0;
    cfg_valid = 1'b1;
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
    case (case_name)
      "frames_and_lost": run_frames_and_lost();
      "stalled_consumer": run_stalled_consumer();
      "reset_without_mode_pins": run_reset_without_mode_pins();
      default: begin
        $display("TEST FAILED: tb_dfs_system seed=%0d: unknown or missing case '%s'", seed,
                 case_name);
        $fatal(1, "unknown case");
      end
    endcase
    sb.print_summary();
    $display("tb_dfs_system %s: %0d own checks, %0d failed", case_name, checks, fails);
    if (sb.checks() == 0 || sb.mismatches() != 0 || sb.unchecked_groups(
            0
        ) != "" || fails != 0 || checks == 0) begin
      $display(
          "TEST FAILED: tb_dfs_system case=%s seed=%0d:%s %0d scoreboard mismatches, %0d checks failed",
          case_name, seed, sb.unchecked_groups(0), sb.mismatches(), fails);
      $fatal(1, "tb_dfs_system");
    end
    $display("TEST PASSED: tb_dfs_system case=%s seed=%0d checks=%0d", case_name, seed,
             sb.checks() + checks);
    $finish;
  end
  /* verilator lint_on WIDTHEXPAND */
endmodule
