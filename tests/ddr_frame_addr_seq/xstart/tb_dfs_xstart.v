// X-start bench of the ddr_frame_addr_seq RTL in Icarus (default parameter set):
// every register starts unknown, rst_n is low for one edge with defined inputs,
// then directed and seeded random tap traffic runs while every output is checked
// for X or Z each cycle. An RTL `if` on an unknown takes its else branch, so this
// run can miss an X that a gate-level run of the netlist would show.
module tb_dfs_xstart;
  localparam CLK_HALF = 5;  // a 10-unit clock period stands for 10 ns (100 MHz)
  localparam STREAMS = 4;
  localparam BA_W = 4;
  localparam ROW_W = 16;
  localparam COL_W = 10;
  localparam TS_W = 16;
  localparam CNT_W = 16;
  localparam ADDR_W = ROW_W + BA_W + COL_W;
  // The specification allows a reset of any length: one edge is the shortest.
  localparam RESET_CYCLES = 1;
  localparam DIRECTED_CYCLES = 100;
  localparam RANDOM_CYCLES = 400;
  localparam RUN_CYCLES = RESET_CYCLES + DIRECTED_CYCLES + RANDOM_CYCLES;
  localparam WATCHDOG_CYCLES = RUN_CYCLES + 50;
  // Control outputs per cycle: applied, active, refused, known and error flags
  // per stream, frame counts, pulses, sticky flags, eight counters, first-error
  // valid.
  localparam CONTROL_BITS = 1 + 4 * STREAMS + STREAMS * CNT_W + 6 + 6 + 8 * CNT_W + 1;
  // Data fields. The specification gives each its value while its flag is low
  // (expected address 0 while unknown, error address 0 before the first error,
  // every first-error field 0 with first_err_valid low), so none is exempt and
  // every field is checked on every cycle; the bits checked under the field's
  // flag are counted apart, to show the qualified case was reached.
  localparam EXPECT_BITS = STREAMS * ADDR_W;
  localparam ERR_ADDR_BITS = STREAMS * ADDR_W;
  localparam CAPTURE_BITS = 3 + 3 + ADDR_W + 2 * TS_W;
  localparam CYCLE_BITS = CONTROL_BITS + EXPECT_BITS + ERR_ADDR_BITS + CAPTURE_BITS;
  localparam MAX_SHOWN = 20;

  // Encodings from the specification, kept apart from the RTL header; the
  // abandon reasons are those the monitor's specification publishes.
  localparam DIR_READ = 1'b0;
  localparam DIR_WRITE = 1'b1;
  localparam COMPLETE = 1'b0;
  localparam ABANDONED = 1'b1;
  localparam [1:0] RES_UNKNOWN = 2'd0;
  localparam [1:0] RES_KNOWN = 2'd1;
  localparam [1:0] RES_CONFIG = 2'd2;
  localparam [3:0] REASON_NONE = 4'd0;
  localparam [3:0] REASON_PRECHARGE = 4'd1;
  localparam [3:0] REASON_DEVICE_RESET = 4'd3;
  localparam MAP_ROW_BANK_COL = 1'b0;
  localparam MAP_BANK_ROW_COL = 1'b1;
  localparam CLASSES = 6;
  localparam CLASS_CONFIG = 0;
  localparam CLASS_JUMP = 1;
  localparam CLASS_SHORT_FRAME = 2;
  localparam CLASS_LOST = 3;
  localparam CLASS_BURST = 4;
  localparam CLASS_UNPLACED = 5;

  reg                       clk;
  reg                       rst_n;
  reg                       s_txn_valid;
  reg                       s_txn_ready;
  reg                       s_txn_outcome;
  reg  [               3:0] s_txn_reason;
  reg                       s_txn_dir;
  reg  [          BA_W-1:0] s_txn_bank;
  reg  [         ROW_W-1:0] s_txn_row;
  reg  [               1:0] s_txn_row_flag;
  reg  [         COL_W-1:0] s_txn_col;
  reg  [               2:0] s_txn_burst_len;
  reg  [               1:0] s_txn_burst_flag;
  reg  [          TS_W-1:0] s_txn_issue_ts;
  reg  [          TS_W-1:0] s_txn_end_ts;
  reg                       cfg_apply;
  reg                       cfg_map;
  reg  [       STREAMS-1:0] cfg_enable;
  reg  [       STREAMS-1:0] cfg_dir;
  reg  [STREAMS*ADDR_W-1:0] cfg_base;
  reg  [STREAMS*ADDR_W-1:0] cfg_frame_len;
  reg  [     STREAMS*3-1:0] cfg_burst_len;
  reg                       clear_sticky;
  wire                      cfg_applied;
  wire [       STREAMS-1:0] stream_active;
  wire [       STREAMS-1:0] stream_cfg_err;
  wire [       STREAMS-1:0] stream_known;
  wire [STREAMS*ADDR_W-1:0] stream_expect;
  wire [ STREAMS*CNT_W-1:0] stream_frames;
  wire [       STREAMS-1:0] stream_err;
  wire [STREAMS*ADDR_W-1:0] stream_err_addr;
  wire [               5:0] err_pulse;
  wire [               5:0] err_sticky;
  wire [         CNT_W-1:0] config_count;
  wire [         CNT_W-1:0] jump_count;
  wire [         CNT_W-1:0] short_frame_count;
  wire [         CNT_W-1:0] lost_count;
  wire [         CNT_W-1:0] burst_count;
  wire [         CNT_W-1:0] unplaced_count;
  wire [         CNT_W-1:0] txn_count;
  wire [         CNT_W-1:0] claimed_count;
  wire                      first_err_valid;
  wire [               2:0] first_err_class;
  wire [               2:0] first_err_stream;
  wire [        ADDR_W-1:0] first_err_addr;
  wire [          TS_W-1:0] first_err_issue_ts;
  wire [          TS_W-1:0] first_err_end_ts;

  ddr_frame_addr_seq u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_txn_valid       (s_txn_valid),
      .s_txn_ready       (s_txn_ready),
      .s_txn_outcome     (s_txn_outcome),
      .s_txn_reason      (s_txn_reason),
      .s_txn_dir         (s_txn_dir),
      .s_txn_bank        (s_txn_bank),
      .s_txn_row         (s_txn_row),
      .s_txn_row_flag    (s_txn_row_flag),
      .s_txn_col         (s_txn_col),
      .s_txn_burst_len   (s_txn_burst_len),
      .s_txn_burst_flag  (s_txn_burst_flag),
      .s_txn_issue_ts    (s_txn_issue_ts),
      .s_txn_end_ts      (s_txn_end_ts),
      .cfg_apply         (cfg_apply),
      .cfg_map           (cfg_map),
      .cfg_enable        (cfg_enable),
      .cfg_dir           (cfg_dir),
      .cfg_base          (cfg_base),
      .cfg_frame_len     (cfg_frame_len),
      .cfg_burst_len     (cfg_burst_len),
      .clear_sticky      (clear_sticky),
      .cfg_applied       (cfg_applied),
      .stream_active     (stream_active),
      .stream_cfg_err    (stream_cfg_err),
      .stream_known      (stream_known),
      .stream_expect     (stream_expect),
      .stream_frames     (stream_frames),
      .stream_err        (stream_err),
      .stream_err_addr   (stream_err_addr),
      .err_pulse         (err_pulse),
      .err_sticky        (err_sticky),
      .config_count      (config_count),
      .jump_count        (jump_count),
      .short_frame_count (short_frame_count),
      .lost_count        (lost_count),
      .burst_count       (burst_count),
      .unplaced_count    (unplaced_count),
      .txn_count         (txn_count),
      .claimed_count     (claimed_count),
      .first_err_valid   (first_err_valid),
      .first_err_class   (first_err_class),
      .first_err_stream  (first_err_stream),
      .first_err_addr    (first_err_addr),
      .first_err_issue_ts(first_err_issue_ts),
      .first_err_end_ts  (first_err_end_ts)
  );

  integer               cycle;
  integer               seed;
  integer               edges;
  integer               unknown_bits;
  integer               unknown_at_start;
  integer               shown;
  reg                   start_count;  // counting the X start: nothing is reported
  integer               checked_cycles;
  integer               control_bits;
  integer               expect_bits;
  integer               expect_known_bits;
  integer               err_addr_bits;
  integer               err_addr_flagged_bits;
  integer               capture_bits;
  integer               capture_valid_bits;
  integer               reset_value_errors;
  integer               stream;
  integer               class_index;
  integer               transfers_offered;
  integer               held_offers;
  integer               directed_used;
  integer               input_unknown_cycles;

  // Each output seen at 1 or non-zero on some cycle: the traffic moved its path.
  reg     [STREAMS-1:0] seen_active;
  reg     [STREAMS-1:0] seen_cfg_err;
  reg     [STREAMS-1:0] seen_known;
  reg     [STREAMS-1:0] seen_err;
  reg     [STREAMS-1:0] seen_frames;
  reg     [STREAMS-1:0] seen_expect;
  reg     [STREAMS-1:0] seen_err_addr;
  reg     [CLASSES-1:0] seen_sticky;
  reg     [        7:0] seen_counter;
  reg     [        4:0] seen_capture;
  reg                   seen_applied;
  // The bench's copy of the configuration it drives, for its stimulus only.
  reg                   bench_map;
  reg     [STREAMS-1:0] bench_dir;
  // One cycle of random stimulus.
  reg     [       31:0] pick;
  reg     [       31:0] pick_more;
  reg     [ ADDR_W-1:0] rand_addr;
  reg     [        2:0] rand_code;
  reg                   rand_dir;
  reg                   in_order;
  reg     [        1:0] rand_stream;

  initial begin
    clk = 1'b0;
    forever #(CLK_HALF) clk = ~clk;
  end

  // Pulses per error class, over the whole run and over the directed part.
  integer class_pulses[0:CLASSES-1];
  integer directed_pulses[0:CLASSES-1];
  // Per stream: base, length, code and next in-order address of the stimulus.
  reg [ADDR_W-1:0] bench_base[0:STREAMS-1];
  reg [ADDR_W-1:0] bench_len[0:STREAMS-1];
  reg [2:0] bench_code[0:STREAMS-1];
  reg [ADDR_W:0] bench_next[0:STREAMS-1];

  // Watchdog by cycle count: a run that stalls never reaches the verdict.
  initial begin
    edges = 0;
    forever begin
      @(posedge clk);
      edges = edges + 1;
      if (edges > WATCHDOG_CYCLES) begin
        $display("TEST FAILED: xstart watchdog after %0d cycles", edges);
        $finish;
      end
    end
  end

  // Counts the bits of a value that are X or Z; the first few are printed.
  task check_bits;
    input [8*24-1:0] what;
    input [127:0] value;
    input integer width;
    integer bit_index;
    begin
      for (bit_index = 0; bit_index < width; bit_index = bit_index + 1) begin
        if (value[bit_index] !== 1'b0 && value[bit_index] !== 1'b1) begin
          unknown_bits = unknown_bits + 1;
          if (shown < MAX_SHOWN && !start_count) begin
            $display("[%0d] CHECK FAILED %0s bit %0d is %b", cycle, what, bit_index,
                     value[bit_index]);
            shown = shown + 1;
          end
        end
      end
    end
  endtask

  // Each value zero-extends into the 128-bit argument; only its own width is checked.
  /* verilator lint_off WIDTHEXPAND */
  task check_outputs;
    begin
      check_bits("cfg_applied", cfg_applied, 1);
      check_bits("stream_active", stream_active, STREAMS);
      check_bits("stream_cfg_err", stream_cfg_err, STREAMS);
      check_bits("stream_known", stream_known, STREAMS);
      check_bits("stream_err", stream_err, STREAMS);
      check_bits("stream_frames", stream_frames, STREAMS * CNT_W);
      check_bits("err_pulse", err_pulse, 6);
      check_bits("err_sticky", err_sticky, 6);
      check_bits("config_count", config_count, CNT_W);
      check_bits("jump_count", jump_count, CNT_W);
      check_bits("short_frame_count", short_frame_count, CNT_W);
      check_bits("lost_count", lost_count, CNT_W);
      check_bits("burst_count", burst_count, CNT_W);
      check_bits("unplaced_count", unplaced_count, CNT_W);
      check_bits("txn_count", txn_count, CNT_W);
      check_bits("claimed_count", claimed_count, CNT_W);
      check_bits("first_err_valid", first_err_valid, 1);
      check_bits("stream_expect", stream_expect, EXPECT_BITS);
      check_bits("stream_err_addr", stream_err_addr, ERR_ADDR_BITS);
      check_bits("first_err_class", first_err_class, 3);
      check_bits("first_err_stream", first_err_stream, 3);
      check_bits("first_err_addr", first_err_addr, ADDR_W);
      check_bits("first_err_issue_ts", first_err_issue_ts, TS_W);
      check_bits("first_err_end_ts", first_err_end_ts, TS_W);
      checked_cycles = checked_cycles + 1;
      control_bits   = control_bits + CONTROL_BITS;
      expect_bits    = expect_bits + EXPECT_BITS;
      err_addr_bits  = err_addr_bits + ERR_ADDR_BITS;
      capture_bits   = capture_bits + CAPTURE_BITS;
      for (stream = 0; stream < STREAMS; stream = stream + 1) begin
        if (stream_known[stream] === 1'b1) expect_known_bits = expect_known_bits + ADDR_W;
        if (stream_err[stream] === 1'b1) err_addr_flagged_bits = err_addr_flagged_bits + ADDR_W;
        if (stream_frames[stream*CNT_W+:CNT_W] !== {CNT_W{1'b0}}) seen_frames[stream] = 1'b1;
        if (stream_expect[stream*ADDR_W+:ADDR_W] !== {ADDR_W{1'b0}}) seen_expect[stream] = 1'b1;
        if (stream_err_addr[stream*ADDR_W+:ADDR_W] !== {ADDR_W{1'b0}}) seen_err_addr[stream] = 1'b1;
      end
      if (first_err_valid === 1'b1) capture_valid_bits = capture_valid_bits + CAPTURE_BITS;
      for (class_index = 0; class_index < CLASSES; class_index = class_index + 1) begin
        if (err_pulse[class_index] === 1'b1)
          class_pulses[class_index] = class_pulses[class_index] + 1;
      end
      seen_applied    = seen_applied | (cfg_applied === 1'b1);
      seen_active     = seen_active | stream_active;
      seen_cfg_err    = seen_cfg_err | stream_cfg_err;
      seen_known      = seen_known | stream_known;
      seen_err        = seen_err | stream_err;
      seen_sticky     = seen_sticky | err_sticky;
      seen_counter[0] = seen_counter[0] | (config_count !== {CNT_W{1'b0}});
      seen_counter[1] = seen_counter[1] | (jump_count !== {CNT_W{1'b0}});
      seen_counter[2] = seen_counter[2] | (short_frame_count !== {CNT_W{1'b0}});
      seen_counter[3] = seen_counter[3] | (lost_count !== {CNT_W{1'b0}});
      seen_counter[4] = seen_counter[4] | (burst_count !== {CNT_W{1'b0}});
      seen_counter[5] = seen_counter[5] | (unplaced_count !== {CNT_W{1'b0}});
      seen_counter[6] = seen_counter[6] | (txn_count !== {CNT_W{1'b0}});
      seen_counter[7] = seen_counter[7] | (claimed_count !== {CNT_W{1'b0}});
      seen_capture[0] = seen_capture[0] | (first_err_valid === 1'b1);
      seen_capture[1] = seen_capture[1] | (first_err_stream !== 3'd0);
      seen_capture[2] = seen_capture[2] | (first_err_addr !== {ADDR_W{1'b0}});
      seen_capture[3] = seen_capture[3] | (first_err_issue_ts !== {TS_W{1'b0}});
      seen_capture[4] = seen_capture[4] | (first_err_end_ts !== {TS_W{1'b0}});
    end
  endtask
  /* verilator lint_on WIDTHEXPAND */

  // The specification: every output is 0 in the cycle after an edge with rst_n low.
  task check_reset_values;
    begin
      if ((|{cfg_applied, stream_active, stream_cfg_err, stream_known, stream_expect,
              stream_frames, stream_err, stream_err_addr, err_pulse, err_sticky, config_count,
              jump_count, short_frame_count, lost_count, burst_count, unplaced_count,
              txn_count, claimed_count, first_err_valid, first_err_class, first_err_stream,
              first_err_addr, first_err_issue_ts, first_err_end_ts}) !== 1'b0) begin
        $display("[%0d] CHECK FAILED an output is not 0 after the reset edge", cycle);
        reset_value_errors = reset_value_errors + 1;
      end
    end
  endtask

  // One cycle: check what the last edge produced, then set the idle inputs of
  // the next cycle (offer fields stay, only the handshake drops).
  task step;
    begin
      // The stimulus itself must be defined from the reset cycle on.
      if (^{rst_n, s_txn_valid, s_txn_ready, s_txn_outcome, s_txn_reason, s_txn_dir, s_txn_bank,
            s_txn_row, s_txn_row_flag, s_txn_col, s_txn_burst_len, s_txn_burst_flag,
            s_txn_issue_ts, s_txn_end_ts, cfg_apply, cfg_map, cfg_enable, cfg_dir, cfg_base,
            cfg_frame_len, cfg_burst_len, clear_sticky} === 1'bx) begin
        $display("[%0d] CHECK FAILED an input is X or Z", cycle);
        input_unknown_cycles = input_unknown_cycles + 1;
      end
      @(negedge clk);
      cycle = cycle + 1;
      check_outputs;
      s_txn_valid  = 1'b0;
      s_txn_ready  = 1'b1;
      cfg_apply    = 1'b0;
      clear_sticky = 1'b0;
    end
  endtask

  // An offer on the tap, taken this cycle unless s_txn_ready is dropped after it.
  task offer;
    input dir;
    input [ADDR_W-1:0] addr;
    input [2:0] code;
    input [1:0] row_flag;
    input [1:0] burst_flag;
    input outcome;
    input [3:0] reason;
    begin
      s_txn_valid      = 1'b1;
      s_txn_ready      = 1'b1;
      s_txn_outcome    = outcome;
      s_txn_reason     = reason;
      s_txn_dir        = dir;
      s_txn_row_flag   = row_flag;
      s_txn_burst_len  = code;
      s_txn_burst_flag = burst_flag;
      if (bench_map == MAP_BANK_ROW_COL) {s_txn_bank, s_txn_row, s_txn_col} = addr;
      else {s_txn_row, s_txn_bank, s_txn_col} = addr;
      s_txn_issue_ts = cycle[TS_W-1:0];
      s_txn_end_ts = cycle[TS_W-1:0] + 16'd5;
      transfers_offered = transfers_offered + 1;
    end
  endtask

  // A complete transfer with a known row and burst length, taken in one cycle.
  task put;
    input dir;
    input [ADDR_W-1:0] addr;
    input [2:0] code;
    begin
      offer(dir, addr, code, RES_KNOWN, RES_KNOWN, COMPLETE, REASON_NONE);
      step;
    end
  endtask

  // One whole frame of a stream in consecutive cycles, from its base to its wrap.
  task walk_frame;
    input [1:0] which;
    reg [ADDR_W:0] addr;
    begin
      addr = {1'b0, bench_base[which]};
      while (addr < {1'b0, bench_base[which]} + {1'b0, bench_len[which]}) begin
        put(bench_dir[which], addr[ADDR_W-1:0], bench_code[which]);
        addr = addr + ({{ADDR_W{1'b0}}, 1'b1} << bench_code[which]);
      end
    end
  endtask

  // Drives one stream's configuration inputs and the bench's copy of them.
  task set_stream;
    input [1:0] which;
    input enable;
    input dir;
    input [ADDR_W-1:0] base;
    input [ADDR_W-1:0] len;
    input [2:0] code;
    begin
      cfg_enable[which] = enable;
      cfg_dir[which] = dir;
      cfg_base[which*ADDR_W+:ADDR_W] = base;
      cfg_frame_len[which*ADDR_W+:ADDR_W] = len;
      cfg_burst_len[which*3+:3] = code;
      bench_dir[which] = dir;
      bench_base[which] = base;
      bench_len[which] = len;
      bench_code[which] = code;
      bench_next[which] = {1'b0, base};
    end
  endtask

  // Four adjacent regions, two write and two read streams, none failing a check.
  task config_good;
    input map;
    begin
      cfg_map   = map;
      bench_map = map;
      set_stream(0, 1'b1, DIR_WRITE, 30'h000, 30'h040, 3'd3);
      set_stream(1, 1'b1, DIR_READ, 30'h040, 30'h040, 3'd3);
      set_stream(2, 1'b1, DIR_WRITE, 30'h080, 30'h040, 3'd3);
      set_stream(3, 1'b1, DIR_READ, 30'h0C0, 30'h020, 3'd2);
    end
  endtask

  // Every stream refused: 0 and 1 overlap, 2 has no burst-length code, 3 has
  // an empty region.
  task config_refuse_all;
    begin
      set_stream(0, 1'b1, DIR_WRITE, 30'h000, 30'h040, 3'd3);
      set_stream(1, 1'b1, DIR_READ, 30'h020, 30'h040, 3'd3);
      set_stream(2, 1'b1, DIR_WRITE, 30'h080, 30'h040, 3'd0);
      set_stream(3, 1'b1, DIR_READ, 30'h0C0, 30'h000, 3'd2);
    end
  endtask

  // A frame that is not whole bursts and a region past the address space,
  // with one stream disabled.
  task config_refuse_two;
    begin
      set_stream(0, 1'b1, DIR_WRITE, 30'h000, 30'h044, 3'd3);
      set_stream(1, 1'b1, DIR_READ, 30'h3FFF_FFF0, 30'h020, 3'd3);
      set_stream(2, 1'b0, DIR_WRITE, 30'h080, 30'h040, 3'd3);
      set_stream(3, 1'b1, DIR_READ, 30'h0C0, 30'h020, 3'd2);
    end
  endtask

  task config_off;
    begin
      for (stream = 0; stream < STREAMS; stream = stream + 1) cfg_enable[stream] = 1'b0;
    end
  endtask

  initial begin
    cycle = 0;
    seed = 11;
    unknown_bits = 0;
    shown = 0;
    checked_cycles = 0;
    control_bits = 0;
    expect_bits = 0;
    expect_known_bits = 0;
    err_addr_bits = 0;
    err_addr_flagged_bits = 0;
    capture_bits = 0;
    capture_valid_bits = 0;
    reset_value_errors = 0;
    input_unknown_cycles = 0;
    transfers_offered = 0;
    held_offers = 0;
    for (class_index = 0; class_index < CLASSES; class_index = class_index + 1) begin
      class_pulses[class_index] = 0;
      directed_pulses[class_index] = 0;
    end
    seen_active = {STREAMS{1'b0}};
    seen_cfg_err = {STREAMS{1'b0}};
    seen_known = {STREAMS{1'b0}};
    seen_err = {STREAMS{1'b0}};
    seen_frames = {STREAMS{1'b0}};
    seen_expect = {STREAMS{1'b0}};
    seen_err_addr = {STREAMS{1'b0}};
    seen_sticky = {CLASSES{1'b0}};
    seen_counter = 8'd0;
    seen_capture = 5'd0;
    seen_applied = 1'b0;
    // Every input defined from the start, the cycle rst_n is low.
    rst_n = 1'b0;
    s_txn_valid = 1'b0;
    s_txn_ready = 1'b1;
    offer(DIR_WRITE, 30'h000, 3'd3, RES_KNOWN, RES_KNOWN, COMPLETE, REASON_NONE);
    s_txn_valid = 1'b0;
    transfers_offered = 0;
    cfg_apply = 1'b0;
    cfg_enable = {STREAMS{1'b0}};
    cfg_dir = {STREAMS{1'b0}};
    cfg_base = {(STREAMS * ADDR_W) {1'b0}};
    cfg_frame_len = {(STREAMS * ADDR_W) {1'b0}};
    cfg_burst_len = {(STREAMS * 3) {1'b0}};
    config_good(MAP_ROW_BANK_COL);
    clear_sticky = 1'b0;
    // Before the first edge every output flop is still unknown: the X start.
    #1;
    start_count = 1'b1;
    check_outputs;
    start_count = 1'b0;
    unknown_at_start = unknown_bits;
    unknown_bits = 0;
    checked_cycles = 0;
    control_bits = 0;
    expect_bits = 0;
    expect_known_bits = 0;
    err_addr_bits = 0;
    err_addr_flagged_bits = 0;
    capture_bits = 0;
    capture_valid_bits = 0;
    for (class_index = 0; class_index < CLASSES; class_index = class_index + 1) begin
      class_pulses[class_index] = 0;
    end
    $display("[0] output bits unknown before the first edge: %0d of %0d", unknown_at_start,
             CYCLE_BITS);

    // One reset edge, then release; checked from the cycle after that edge on.
    repeat (RESET_CYCLES) step;
    check_reset_values;
    rst_n = 1'b1;

    // Not judged before the first apply: a transfer, then an offer held two
    // cycles by back-pressure (valid high, ready low) before it is taken.
    put(DIR_WRITE, 30'h000, 3'd3);
    offer(DIR_WRITE, 30'h008, 3'd3, RES_KNOWN, RES_KNOWN, COMPLETE, REASON_NONE);
    s_txn_ready = 1'b0;
    step;
    s_txn_valid = 1'b1;
    s_txn_ready = 1'b0;
    step;
    s_txn_valid = 1'b1;
    step;

    // Apply the four streams; judged from the transfer on the apply cycle on.
    config_good(MAP_ROW_BANK_COL);
    cfg_apply = 1'b1;
    step;
    step;
    // A whole frame on every stream: anchor, in order, wrap.
    walk_frame(0);
    walk_frame(1);
    walk_frame(2);
    walk_frame(3);
    step;

    // Stream 0 expects its base: a skip (JUMP), then an early return to the
    // base (SHORT_FRAME), then an abandoned transfer at the expected address,
    // the way a device reset cuts a write short on the monitor (LOST).
    put(DIR_WRITE, 30'h010, 3'd3);
    put(DIR_WRITE, 30'h000, 3'd3);
    offer(DIR_WRITE, 30'h008, 3'd3, RES_KNOWN, RES_KNOWN, ABANDONED, REASON_DEVICE_RESET);
    step;
    // Stream 2: abandoned away from its expected address (LOST, position kept).
    offer(DIR_WRITE, 30'h0A0, 3'd3, RES_KNOWN, RES_KNOWN, ABANDONED, REASON_PRECHARGE);
    step;
    // Stream 1: a wrong length at the expected address (BURST), then a skip
    // with a wrong length (JUMP and BURST in one transfer).
    put(DIR_READ, 30'h040, 3'd2);
    put(DIR_READ, 30'h050, 3'd4);
    // Stream 3: burst length flagged unknown (BURST), configured length as good
    // as a known one (no error).
    offer(DIR_READ, 30'h0C0, 3'd2, RES_KNOWN, RES_UNKNOWN, COMPLETE, REASON_NONE);
    step;
    offer(DIR_READ, 30'h0C4, 3'd2, RES_KNOWN, RES_CONFIG, COMPLETE, REASON_NONE);
    step;
    // A read with its row flagged unknown: UNPLACED, both read streams lose
    // their position and re-anchor without error.
    offer(DIR_READ, 30'h048, 3'd3, RES_UNKNOWN, RES_KNOWN, COMPLETE, REASON_NONE);
    step;
    put(DIR_READ, 30'h048, 3'd3);
    put(DIR_READ, 30'h0D0, 3'd2);
    step;
    step;
    step;

    // Clear in the cycle a JUMP is decided (the transfer two cycles before),
    // then a clear with nothing decided.
    put(DIR_WRITE, 30'h030, 3'd3);
    step;
    clear_sticky = 1'b1;
    step;
    step;
    step;
    clear_sticky = 1'b1;
    step;
    step;
    // First error after the clear on stream 1, a BURST.
    put(DIR_READ, 30'h050, 3'd1);
    step;
    step;

    // Refused settings: transfers in the cycle before the apply and on it.
    put(DIR_WRITE, 30'h018, 3'd3);
    config_refuse_all;
    cfg_apply = 1'b1;
    put(DIR_WRITE, 30'h000, 3'd3);
    step;
    step;
    config_refuse_two;
    cfg_apply = 1'b1;
    step;
    step;
    step;
    // Every stream disabled: nothing raised, nothing judged.
    config_off;
    cfg_apply = 1'b1;
    step;
    put(DIR_WRITE, 30'h000, 3'd3);
    step;
    // Bank-row-column map, applies in consecutive cycles, a frame on stream 0.
    config_good(MAP_BANK_ROW_COL);
    cfg_apply = 1'b1;
    step;
    cfg_apply = 1'b1;
    step;
    step;
    walk_frame(0);
    step;
    // Back to the row-bank-column map for the random part.
    config_good(MAP_ROW_BANK_COL);
    cfg_apply = 1'b1;
    step;
    step;
    step;
    if (cycle > RESET_CYCLES + DIRECTED_CYCLES) begin
      $display("TEST FAILED: directed traffic took %0d cycles, %0d planned", cycle - RESET_CYCLES,
               DIRECTED_CYCLES);
      $finish;
    end
    directed_used = cycle - RESET_CYCLES;
    while (cycle < RESET_CYCLES + DIRECTED_CYCLES) step;
    for (class_index = 0; class_index < CLASSES; class_index = class_index + 1) begin
      directed_pulses[class_index] = class_pulses[class_index];
    end
    $display("[%0d] directed traffic in %0d cycles, pulses per class:", cycle, directed_used);
    $display("[%0d] config %0d jump %0d short %0d lost %0d burst %0d unplaced %0d", cycle,
             directed_pulses[CLASS_CONFIG], directed_pulses[CLASS_JUMP],
             directed_pulses[CLASS_SHORT_FRAME], directed_pulses[CLASS_LOST],
             directed_pulses[CLASS_BURST], directed_pulses[CLASS_UNPLACED]);

    // Seeded random tap traffic: mostly in order per stream, with skips, stray
    // addresses, wrong lengths and flags, abandoned transfers, back-pressure
    // (a held offer keeps its fields), clears and applies, all defined values.
    while (cycle < RUN_CYCLES) begin
      pick = $random(seed);
      pick_more = $random(seed);
      if (s_txn_valid === 1'b1 && s_txn_ready === 1'b0) begin
        held_offers = held_offers + 1;
      end else begin
        rand_stream = pick[1:0];
        in_order = pick[3:2] != 2'd0;
        rand_dir = (pick[7:4] == 4'd0) ? !bench_dir[rand_stream] : bench_dir[rand_stream];
        rand_code = (pick[11:8] == 4'd0) ? pick_more[2:0] : bench_code[rand_stream];
        if (in_order) rand_addr = bench_next[rand_stream][ADDR_W-1:0];
        else if (pick[13:12] == 2'd0) rand_addr = pick_more[ADDR_W-1:0];
        else rand_addr = {{(ADDR_W - 9) {1'b0}}, pick_more[11:5], 2'b00};
        offer(rand_dir, rand_addr, rand_code, (pick[18:14] == 5'd0) ? pick_more[13:12] : RES_KNOWN,
              (pick[22:19] == 4'd0) ? pick_more[15:14] : RES_KNOWN, pick[26:23] == 4'd0,
              pick_more[19:16]);
        s_txn_valid = pick[29:27] != 3'd0;
        if (in_order && s_txn_valid) begin
          bench_next[rand_stream] = bench_next[rand_stream]
              + ({{ADDR_W{1'b0}}, 1'b1} << bench_code[rand_stream]);
          if (bench_next[rand_stream] >= {1'b0, bench_base[rand_stream]}
              + {1'b0, bench_len[rand_stream]})
            bench_next[rand_stream] = {1'b0, bench_base[rand_stream]};
        end
      end
      s_txn_ready  = pick_more[22:20] != 3'd0;
      clear_sticky = pick_more[27:23] == 5'd0;
      if (pick_more[31:28] == 4'd0 && pick[31:30] == 2'd0) begin
        if (pick[0]) config_refuse_all;
        else config_good(pick[1]);
        cfg_apply = 1'b1;
      end
      // step drops the handshake; a held offer raises it again next cycle.
      if (s_txn_valid === 1'b1 && s_txn_ready === 1'b0) begin
        step;
        s_txn_valid = 1'b1;
        s_txn_ready = 1'b0;
      end else begin
        step;
      end
    end

    $display("xstart: %0d cycles checked, %0d control bits, %0d expected-address bits",
             checked_cycles, control_bits, expect_bits);
    $display("xstart: %0d error-address bits, %0d first-error capture bits", err_addr_bits,
             capture_bits);
    $display("xstart: under their flag: %0d expected-address, %0d error-address, %0d capture bits",
             expect_known_bits, err_addr_flagged_bits, capture_valid_bits);
    $display("xstart: pulses config %0d jump %0d short %0d lost %0d burst %0d unplaced %0d",
             class_pulses[CLASS_CONFIG], class_pulses[CLASS_JUMP], class_pulses[CLASS_SHORT_FRAME],
             class_pulses[CLASS_LOST], class_pulses[CLASS_BURST], class_pulses[CLASS_UNPLACED]);
    $display("xstart: %0d offers, %0d cycles an offer was held by back-pressure",
             transfers_offered, held_offers);
    $display("xstart: %0d transfers counted, %0d claimed since the last clear, %0d unknown bits",
             txn_count, claimed_count, unknown_bits);
    if (unknown_at_start == 0) $display("TEST FAILED: no output was unknown before reset");
    else if (unknown_bits != 0) $display("TEST FAILED: %0d output bits X or Z", unknown_bits);
    else if (input_unknown_cycles != 0)
      $display("TEST FAILED: %0d cycles with an input X or Z", input_unknown_cycles);
    else if (reset_value_errors != 0) $display("TEST FAILED: an output not 0 after reset");
    else if (checked_cycles != RUN_CYCLES || control_bits != RUN_CYCLES * CONTROL_BITS
             || expect_bits != RUN_CYCLES * EXPECT_BITS
             || err_addr_bits != RUN_CYCLES * ERR_ADDR_BITS
             || capture_bits != RUN_CYCLES * CAPTURE_BITS)
      $display("TEST FAILED: %0d cycles checked, %0d planned", checked_cycles, RUN_CYCLES);
    else if (directed_pulses[CLASS_CONFIG] == 0 || directed_pulses[CLASS_JUMP] == 0
             || directed_pulses[CLASS_SHORT_FRAME] == 0 || directed_pulses[CLASS_LOST] == 0
             || directed_pulses[CLASS_BURST] == 0 || directed_pulses[CLASS_UNPLACED] == 0)
      $display("TEST FAILED: a directed error class never fired");
    else if (expect_known_bits == 0 || err_addr_flagged_bits == 0 || capture_valid_bits == 0)
      $display("TEST FAILED: a data field was never checked under its flag");
    else if (!seen_applied || seen_active !== {STREAMS{1'b1}}
             || seen_cfg_err !== {STREAMS{1'b1}} || seen_known !== {STREAMS{1'b1}}
             || seen_err !== {STREAMS{1'b1}} || seen_frames !== {STREAMS{1'b1}}
             || seen_expect !== {STREAMS{1'b1}} || seen_err_addr !== {STREAMS{1'b1}}
             || seen_sticky !== {CLASSES{1'b1}} || seen_counter !== 8'hFF
             || seen_capture !== 5'h1F)
      $display(
          "TEST FAILED: an output never moved (%b %b %b %b %b %b %b %b %b %b %b)",
          seen_applied,
          seen_active,
          seen_cfg_err,
          seen_known,
          seen_err,
          seen_frames,
          seen_expect,
          seen_err_addr,
          seen_sticky,
          seen_counter,
          seen_capture
      );
    else
      $display(
          "TEST PASSED: xstart checks=%0d",
          control_bits + expect_bits + err_addr_bits + capture_bits
      );
    $finish;
  end
endmodule
