// Unit bench for dcm_mode_state and dcm_sync_2ff: the two-flop synchronizer,
// the two-cycle stability filter and its reset, the pending pin change and
// every rule of the mode-state table, against a cycle model written from the
// specification.
module tb_dcm_mode_state;

  localparam int MAX_ERRORS_SHOWN = 20;
  localparam int WATCHDOG_CYCLES = 100000;
  localparam int RANDOM_CYCLES = 30000;
  localparam int RESET_CYCLES = 8;
  localparam int WORD_W = 12;
  // Edges from a pin change to the word being accepted: two synchronizer
  // flops, then the word must equal the previous one at an edge.
  localparam int ACCEPT_EDGES = 4;
  // With steady pins the mode is UNKNOWN in cycles 1 to 4 after the last
  // reset cycle and CONFIG from cycle 5: four cycles after the reset.
  localparam int RESET_TO_CONFIG = 4;

  // Encodings from the specification, kept apart from the RTL header.
  localparam logic [1:0] RES_UNKNOWN = 2'd0;
  localparam logic [1:0] RES_KNOWN = 2'd1;
  localparam logic [1:0] RES_CONFIG = 2'd2;

  // The configuration word as it crosses: {valid, burst code, read, write}.
  typedef struct packed {
    logic       valid;
    logic [2:0] bl;
    logic [3:0] rl;
    logic [3:0] wl;
  } word_t;

  typedef struct packed {
    logic [1:0] res;
    logic [2:0] bl;
    logic [3:0] rl;
    logic [3:0] wl;
  } mode_t;

  // What the bench drives in one cycle.
  typedef struct packed {
    logic rst_n;
    logic dev_reset;
    word_t pins;
    logic mr0_legal;
    logic mode_illegal;
    logic [2:0] bl;
    logic [3:0] rl;
    logic [3:0] wl;
    logic any_live_next;
  } stim_t;

  logic        clk;
  logic        rst_n;
  logic        dev_reset;
  logic        cfg_valid;
  logic [ 2:0] cfg_burst_len;
  logic [ 3:0] cfg_read_lat;
  logic [ 3:0] cfg_write_lat;
  logic        mr0_write_legal;
  logic        mode_write_illegal;
  logic [ 2:0] cmd_mode_bl;
  logic [ 3:0] cmd_mode_rl;
  logic [ 3:0] cmd_mode_wl;
  logic        any_live_next;
  wire  [ 1:0] mode_res;
  wire  [ 2:0] mode_bl;
  wire  [ 3:0] mode_rl;
  wire  [ 3:0] mode_wl;
  wire         cfg_change_pending;
  // The synchronizer wrapper on its own, at a word width and at its default.
  logic [11:0] sync_in_wide;
  wire  [11:0] sync_out_wide;
  logic        sync_in_one;
  wire         sync_out_one;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  dcm_mode_state dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .dev_reset         (dev_reset),
      .cfg_valid         (cfg_valid),
      .cfg_burst_len     (cfg_burst_len),
      .cfg_read_lat      (cfg_read_lat),
      .cfg_write_lat     (cfg_write_lat),
      .mr0_write_legal   (mr0_write_legal),
      .mode_write_illegal(mode_write_illegal),
      .cmd_mode_bl       (cmd_mode_bl),
      .cmd_mode_rl       (cmd_mode_rl),
      .cmd_mode_wl       (cmd_mode_wl),
      .any_live_next     (any_live_next),
      .mode_res          (mode_res),
      .mode_bl           (mode_bl),
      .mode_rl           (mode_rl),
      .mode_wl           (mode_wl),
      .cfg_change_pending(cfg_change_pending)
  );

  dcm_sync_2ff #(
      .WIDTH(WORD_W)
  ) u_sync_wide (
      .clk     (clk),
      .async_in(sync_in_wide),
      .sync_out(sync_out_wide)
  );

  dcm_sync_2ff u_sync_one (
      .clk     (clk),
      .async_in(sync_in_one),
      .sync_out(sync_out_one)
  );

  int unsigned        seed;
  int                 checks = 0;
  int                 errors = 0;
  int                 cycle = 0;
  bit                 model_known = 1'b0;
  // Model registers: synchronizer, filter and the mask of its stale sample
  // after a reset, applied word, mode in force.
  word_t              sync_first;
  word_t              sync_second;
  bit                 sync_stale;
  word_t              filter_prev;
  word_t              accepted;
  word_t              applied;
  mode_t              mode;
  logic               pending_flop;
  // Model of the standalone synchronizers: what went in one and two edges ago.
  logic        [11:0] wide_in_1;
  logic        [11:0] wide_in_2;
  logic               one_in_1;
  logic               one_in_2;
  int                 sync_edges = 0;
  // Stimulus coverage, required complete at the end.
  int                 cov_applied_config = 0;
  int                 cov_applied_invalid_from_config = 0;
  int                 cov_applied_invalid_from_known = 0;
  int                 cov_held_by_live = 0;
  int                 cov_discarded_by_write = 0;
  int                 cov_illegal_overridden = 0;
  int                 cov_illegal_to_unknown = 0;
  int                 cov_reset_valid = 0;
  int                 cov_reset_invalid = 0;
  int                 cov_stale_masked = 0;
  int                 cov_table_cases = 0;
  int                 cov_dev_reset_valid = 0;
  int                 cov_dev_reset_invalid = 0;
  int                 cov_dev_reset_pending = 0;

  `define CHECK(NAME, GOT, EXP) \
    begin \
      checks++; \
      if ((GOT) !== (EXP)) begin \
        errors++; \
        if (errors <= MAX_ERRORS_SHOWN) \
          $display("ERROR cycle %0d: %s got 'h%0h expected 'h%0h", cycle, NAME, GOT, EXP); \
      end \
    end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("TEST FAILED: tb_dcm_mode_state watchdog after %0d cycles", WATCHDOG_CYCLES);
    $fatal(1);
  end

  // A word is valid when cfg_valid is high and every field is legal; an
  // invalid word is normalised to all zeros before the filter.
  function automatic bit word_is_valid(input word_t word);
    return word.valid && (word.bl >= 3'd1) && (word.bl <= 3'd4) && (word.rl >= 4'd2) &&
        (word.wl >= 4'd1);
  endfunction

  function automatic word_t normalise(input word_t word);
    return word_is_valid(word) ? word : '0;
  endfunction

  function automatic mode_t mode_from_word(input word_t word);
    if (!word.valid) return '0;
    return '{res: RES_CONFIG, bl: word.bl, rl: word.rl, wl: word.wl};
  endfunction

  // The model at the edge that ends the cycle of 'stim'. A monitor reset sets
  // the filter and the applied word to the invalid word and the mode UNKNOWN;
  // in the cycle after it the filter sees the invalid word instead of the
  // synchronizer's sample from before the reset edge.
  task automatic model_clock(input stim_t stim);
    word_t filtered = sync_stale ? '0 : normalise(sync_second);
    bit    request = (accepted != applied);
    word_t applied_next = applied;
    mode_t mode_next = mode;
    word_t accepted_next = (filtered == filter_prev) ? filtered : accepted;
    word_t prev_next = filtered;
    bit    stale_next = 1'b0;
    if (sync_stale && (normalise(sync_second) != '0)) cov_stale_masked++;
    if (!stim.rst_n) begin
      mode_next = '0;
      applied_next = '0;
      accepted_next = '0;
      prev_next = '0;
      stale_next = 1'b1;
      if (word_is_valid(stim.pins)) cov_reset_valid++;
      else cov_reset_invalid++;
    end else if (stim.dev_reset) begin
      mode_next = mode_from_word(accepted);
      applied_next = accepted;
      if (accepted.valid) cov_dev_reset_valid++;
      else cov_dev_reset_invalid++;
      if (request) cov_dev_reset_pending++;
    end else if (stim.mr0_legal) begin
      mode_next = '{res: RES_KNOWN, bl: stim.bl, rl: stim.rl, wl: stim.wl};
      applied_next = accepted;
      if (request) cov_discarded_by_write++;
    end else begin
      if (stim.mode_illegal) mode_next = '0;
      if (request && !stim.any_live_next) begin
        applied_next = accepted;
        if (accepted.valid) begin
          mode_next = mode_from_word(accepted);
          cov_applied_config++;
          if (stim.mode_illegal) cov_illegal_overridden++;
        end else if (mode_next.res == RES_CONFIG) begin
          mode_next = '0;
          cov_applied_invalid_from_config++;
        end else if (mode_next.res == RES_KNOWN) begin
          cov_applied_invalid_from_known++;
        end
      end else if (request) begin
        cov_held_by_live++;
      end
      if (stim.mode_illegal && (mode_next.res == RES_UNKNOWN)) cov_illegal_to_unknown++;
    end
    sync_second  = sync_first;
    sync_first   = stim.pins;
    sync_stale   = stale_next;
    filter_prev  = prev_next;
    accepted     = accepted_next;
    applied      = applied_next;
    mode         = mode_next;
    pending_flop = (accepted != applied);
    // Every register the outputs depend on is reset, so one reset edge makes
    // the model exact whatever the power-up values.
    if (!stim.rst_n) model_known = 1'b1;
  endtask

  task automatic check_outputs();
    if (sync_edges >= 2) begin
      `CHECK("sync_out (WIDTH 12)", sync_out_wide, wide_in_2)
      `CHECK("sync_out (WIDTH 1)", sync_out_one, one_in_2)
    end
    if (!model_known) return;
    `CHECK("mode_res", mode_res, mode.res)
    `CHECK("mode_bl", mode_bl, mode.bl)
    `CHECK("mode_rl", mode_rl, mode.rl)
    `CHECK("mode_wl", mode_wl, mode.wl)
    `CHECK("cfg_change_pending", cfg_change_pending, pending_flop)
  endtask

  task automatic apply(input stim_t stim);
    rst_n              = stim.rst_n;
    dev_reset          = stim.dev_reset;
    cfg_valid          = stim.pins.valid;
    cfg_burst_len      = stim.pins.bl;
    cfg_read_lat       = stim.pins.rl;
    cfg_write_lat      = stim.pins.wl;
    mr0_write_legal    = stim.mr0_legal;
    mode_write_illegal = stim.mode_illegal;
    cmd_mode_bl        = stim.bl;
    cmd_mode_rl        = stim.rl;
    cmd_mode_wl        = stim.wl;
    any_live_next      = stim.any_live_next;
  endtask

  // One cycle: drive 1 after the edge, check just before the next edge, then
  // advance the models at that edge.
  task automatic run_cycle(input stim_t stim);
    logic [11:0] wide_value = 12'($urandom);
    logic        one_value = 1'($urandom);
    apply(stim);
    sync_in_wide = wide_value;
    sync_in_one  = one_value;
    #8;
    check_outputs();
    @(posedge clk);
    model_clock(stim);
    wide_in_2 = wide_in_1;
    wide_in_1 = wide_value;
    one_in_2  = one_in_1;
    one_in_1  = one_value;
    sync_edges++;
    cycle++;
    #1;
  endtask

  // The inputs of a quiet cycle with 'pins' on the configuration pins.
  function automatic stim_t quiet(input word_t pins, input logic any_live = 1'b0);
    stim_t stim = '0;
    stim.rst_n = 1'b1;
    stim.pins = pins;
    stim.any_live_next = any_live;
    return stim;
  endfunction

  function automatic word_t legal_word();
    word_t word;
    word.valid = 1'b1;
    word.bl = 3'($urandom_range(4, 1));
    word.rl = 4'($urandom_range(15, 2));
    word.wl = 4'($urandom_range(15, 1));
    return word;
  endfunction

  // A word with cfg_valid high and one or more reserved fields.
  function automatic word_t reserved_word();
    word_t word = legal_word();
    case ($urandom_range(
        2, 0
    ))
      0: word.bl = ($urandom_range(1, 0) == 0) ? 3'd0 : 3'($urandom_range(7, 5));
      1: word.rl = 4'($urandom_range(1, 0));
      default: word.wl = 4'd0;
    endcase
    return word;
  endfunction

  function automatic word_t other_legal_word(input word_t avoid);
    word_t word = legal_word();
    while (word == avoid) word = legal_word();
    return word;
  endfunction

  task automatic hold(input word_t pins, input int cycles, input logic any_live = 1'b0);
    repeat (cycles) run_cycle(quiet(pins, any_live));
  endtask

  task automatic monitor_reset(input word_t pins, input int cycles = RESET_CYCLES);
    stim_t stim = quiet(pins);
    stim.rst_n = 1'b0;
    repeat (cycles) run_cycle(stim);
  endtask

  // A legal word doubles as the fields of a mode write; its valid bit is
  // not part of those.
  /* verilator lint_off UNUSEDSIGNAL */
  task automatic mode_write(input word_t pins, input word_t fields, input logic any_live = 1'b0);
    stim_t stim = quiet(pins, any_live);
    stim.mr0_legal = 1'b1;
    stim.bl = fields.bl;
    stim.rl = fields.rl;
    stim.wl = fields.wl;
    run_cycle(stim);
  endtask

  task automatic illegal_write(input word_t pins, input logic any_live);
    stim_t stim = quiet(pins, any_live);
    stim.mode_illegal = 1'b1;
    stim.bl = 3'($urandom);
    stim.rl = 4'($urandom);
    stim.wl = 4'($urandom);
    run_cycle(stim);
  endtask

  task automatic expect_mode(input string what, input logic [1:0] res, input word_t fields);
    `CHECK({what, ": mode_res"}, mode_res, res)
    `CHECK({what, ": mode_bl"}, mode_bl, (res == RES_UNKNOWN) ? 3'd0 : fields.bl)
    `CHECK({what, ": mode_rl"}, mode_rl, (res == RES_UNKNOWN) ? 4'd0 : fields.rl)
    `CHECK({what, ": mode_wl"}, mode_wl, (res == RES_UNKNOWN) ? 4'd0 : fields.wl)
  endtask
  /* verilator lint_on UNUSEDSIGNAL */

  // The exact cycle of acceptance, written out from the specification: the
  // new word is on the pins from edge 0; pending is seen after edge 4, and
  // with nothing live the word is in force after edge 5.
  task automatic directed_filter_timing();
    word_t first = legal_word();
    word_t second = other_legal_word(first);
    word_t third;
    monitor_reset(first);
    hold(first, RESET_TO_CONFIG);
    expect_mode("after reset", RES_CONFIG, first);
    for (int edge_index = 1; edge_index <= ACCEPT_EDGES + 1; edge_index++) begin
      run_cycle(quiet(second));
      `CHECK($sformatf("pending after edge %0d of a new word", edge_index), cfg_change_pending,
             edge_index == ACCEPT_EDGES)
      expect_mode($sformatf("mode after edge %0d of a new word", edge_index), RES_CONFIG,
                  (edge_index <= ACCEPT_EDGES) ? first : second);
    end
    // A word held one cycle only is never accepted.
    third = other_legal_word(second);
    run_cycle(quiet(third));
    for (int edge_index = 0; edge_index < 10; edge_index++) begin
      run_cycle(quiet(second));
      `CHECK("pending after a one-cycle word", cfg_change_pending, 1'b0)
      expect_mode("mode after a one-cycle word", RES_CONFIG, second);
    end
    // Held two cycles it is, and the word that follows it too.
    run_cycle(quiet(third));
    run_cycle(quiet(third));
    hold(second, 3);
    expect_mode("mode after a two-cycle word", RES_CONFIG, third);
    hold(second, 3);
    expect_mode("mode after the word that follows it", RES_CONFIG, second);
    // A change caught mid-skew: one field arrives a cycle before the others.
    third = other_legal_word(second);
    begin
      word_t skewed = second;
      skewed.bl = third.bl;
      run_cycle(quiet(skewed));
      hold(third, ACCEPT_EDGES + 2);
      expect_mode("mode after a skewed change", RES_CONFIG, third);
    end
  endtask

  // Pending held while anything is live, applied the first cycle nothing is.
  task automatic directed_pending_hold();
    word_t first = legal_word();
    word_t second = other_legal_word(first);
    monitor_reset(first);
    hold(first, RESET_TO_CONFIG);
    hold(second, 30, 1'b1);
    `CHECK("pending held while live", cfg_change_pending, 1'b1)
    expect_mode("mode held while live", RES_CONFIG, first);
    run_cycle(quiet(second, 1'b0));
    `CHECK("pending after the first idle cycle", cfg_change_pending, 1'b0)
    expect_mode("mode after the first idle cycle", RES_CONFIG, second);
    hold(second, 3, 1'b1);
  endtask

  // A legal register-0 write discards the request; the mode stays KNOWN.
  task automatic directed_write_discards();
    word_t first = legal_word();
    word_t second = other_legal_word(first);
    word_t fields = legal_word();
    monitor_reset(first);
    hold(first, RESET_TO_CONFIG);
    hold(second, 10, 1'b1);
    mode_write(second, fields);
    `CHECK("pending after a legal mode write", cfg_change_pending, 1'b0)
    expect_mode("mode after a legal mode write", RES_KNOWN, fields);
    hold(second, 10);
    expect_mode("mode stays KNOWN after a discarded request", RES_KNOWN, fields);
    // A legal write with nothing pending.
    fields = legal_word();
    mode_write(second, fields);
    hold(second, 2);
    expect_mode("mode after a second legal write", RES_KNOWN, fields);
  endtask

  // An illegal mode write makes the mode UNKNOWN; a request applied in the
  // same cycle wins; a request held by live work is applied later.
  task automatic directed_illegal_write();
    word_t first = legal_word();
    word_t second = other_legal_word(first);
    monitor_reset(first);
    hold(first, RESET_TO_CONFIG);
    illegal_write(first, 1'b0);
    expect_mode("mode after an illegal write", RES_UNKNOWN, first);
    hold(first, 3);
    expect_mode("mode stays UNKNOWN", RES_UNKNOWN, first);
    hold(second, ACCEPT_EDGES, 1'b1);
    illegal_write(second, 1'b0);
    expect_mode("illegal write with a request applied", RES_CONFIG, second);
    first = other_legal_word(second);
    hold(first, ACCEPT_EDGES, 1'b1);
    illegal_write(first, 1'b1);
    expect_mode("illegal write with a request held", RES_UNKNOWN, first);
    hold(first, 1, 1'b0);
    expect_mode("held request applied after the illegal write", RES_CONFIG, first);
  endtask

  // Clearing cfg_valid: CONFIG becomes UNKNOWN, KNOWN is left alone. A word
  // with a reserved field is treated as invalid, and changes between invalid
  // words make no request.
  task automatic directed_invalid_words();
    word_t first = legal_word();
    word_t invalid = legal_word();
    word_t fields = legal_word();
    invalid.valid = 1'b0;
    monitor_reset(first);
    hold(first, RESET_TO_CONFIG);
    hold(invalid, ACCEPT_EDGES + 2);
    expect_mode("cfg_valid cleared from CONFIG", RES_UNKNOWN, first);
    invalid = reserved_word();
    hold(invalid, ACCEPT_EDGES + 2);
    `CHECK("no request between invalid words", cfg_change_pending, 1'b0)
    first = legal_word();
    hold(first, ACCEPT_EDGES + 2);
    expect_mode("valid word after invalid", RES_CONFIG, first);
    invalid = reserved_word();
    hold(invalid, ACCEPT_EDGES + 2);
    expect_mode("reserved field from CONFIG", RES_UNKNOWN, first);
    first = legal_word();
    hold(first, ACCEPT_EDGES + 2);
    mode_write(first, fields);
    invalid = first;
    invalid.valid = 1'b0;
    hold(invalid, ACCEPT_EDGES + 2);
    expect_mode("cfg_valid cleared from KNOWN", RES_KNOWN, fields);
    `CHECK("request consumed with KNOWN left alone", cfg_change_pending, 1'b0)
    hold(reserved_word(), ACCEPT_EDGES + 2);
    expect_mode("reserved field from KNOWN", RES_KNOWN, fields);
  endtask

  // Device reset with valid and invalid pins; it takes the accepted word and
  // drops the request. A monitor reset during a pending request.
  task automatic directed_resets();
    word_t first = legal_word();
    word_t second = other_legal_word(first);
    word_t invalid = reserved_word();
    stim_t stim;
    monitor_reset(first);
    hold(first, RESET_TO_CONFIG);
    mode_write(first, second);
    stim = quiet(first);
    stim.dev_reset = 1'b1;
    run_cycle(stim);
    expect_mode("device reset, valid pins", RES_CONFIG, first);
    hold(second, ACCEPT_EDGES, 1'b1);
    `CHECK("pending before a device reset", cfg_change_pending, 1'b1)
    stim = quiet(second);
    stim.dev_reset = 1'b1;
    run_cycle(stim);
    run_cycle(stim);
    `CHECK("pending after a device reset", cfg_change_pending, 1'b0)
    expect_mode("device reset takes the accepted word", RES_CONFIG, second);
    invalid.valid = 1'b0;
    hold(invalid, ACCEPT_EDGES, 1'b1);
    stim = quiet(invalid);
    stim.dev_reset = 1'b1;
    run_cycle(stim);
    expect_mode("device reset, invalid pins", RES_UNKNOWN, first);
    hold(invalid, 3);
    // Monitor reset in the middle of a pending request.
    hold(first, ACCEPT_EDGES, 1'b1);
    `CHECK("pending before a one-cycle monitor reset", cfg_change_pending, 1'b1)
    monitor_reset(first, 1);
    `CHECK("pending after a one-cycle monitor reset", cfg_change_pending, 1'b0)
    expect_mode("one-cycle monitor reset", RES_UNKNOWN, first);
    hold(first, RESET_TO_CONFIG);
    expect_mode("CONFIG four cycles after a one-cycle reset", RES_CONFIG, first);
  endtask

  function automatic word_t pins_at(input word_t after[$], input int index);
    return (index < after.size()) ? after[index] : after[after.size()-1];
  endfunction

  // The specification's table "After a monitor reset". The pins hold prior,
  // then the reset lasts reset_len cycles; after[c] is on the pins in cycle
  // c, cycle 0 being the last reset cycle, and the last word of after holds.
  // k is the first cycle whose normalised pins equal those of the cycle
  // before, W that word.
  task automatic reset_table_case(input string what, input word_t prior, input int reset_len,
                                  input word_t after[$]);
    stim_t stim;
    int    k;
    word_t w;
    hold(prior, 3);
    stim = quiet(prior);
    stim.rst_n = 1'b0;
    // Pins that change during the reset are never seen.
    for (int index = 1; index < reset_len; index++) begin
      stim.pins = ($urandom_range(1, 0) == 0) ? legal_word() : reserved_word();
      run_cycle(stim);
    end
    stim.pins = after[0];
    run_cycle(stim);
    k = 1;
    while (normalise(pins_at(after, k)) != normalise(pins_at(after, k - 1))) k++;
    w = normalise(pins_at(after, k));
    cov_table_cases++;
    for (int c = 1; c <= k + 4; c++) begin
      if (c <= k + 3) begin
        expect_mode($sformatf("%s: cycle %0d of k = %0d", what, c, k), RES_UNKNOWN, w);
        `CHECK($sformatf("%s: pending in cycle %0d of k = %0d", what, c, k), cfg_change_pending,
               (c == k + 3) ? w.valid : 1'b0)
      end else begin
        expect_mode($sformatf("%s: cycle k+4, k = %0d", what, k),
                    w.valid ? RES_CONFIG : RES_UNKNOWN, w);
        `CHECK($sformatf("%s: pending in cycle k+4", what), cfg_change_pending, 1'b0)
      end
      run_cycle(quiet(pins_at(after, c)));
    end
  endtask

  // The same table after the power-up reset, whose cycle 0 was driven at
  // time 0.
  task automatic reset_table_case_after_power_up(input word_t after[$]);
    int    k;
    word_t w;
    k = 1;
    while (normalise(pins_at(after, k)) != normalise(pins_at(after, k - 1))) k++;
    w = normalise(pins_at(after, k));
    cov_table_cases++;
    for (int c = 1; c <= k + 4; c++) begin
      expect_mode($sformatf("power-up: cycle %0d of k = %0d", c, k),
                  (c <= k + 3 || !w.valid) ? RES_UNKNOWN : RES_CONFIG, w);
      `CHECK($sformatf("power-up: pending in cycle %0d", c), cfg_change_pending,
             (c == k + 3) ? w.valid : 1'b0)
      run_cycle(quiet(pins_at(after, c)));
    end
  endtask

  task automatic directed_reset_table();
    word_t first = legal_word();
    word_t second = other_legal_word(first);
    word_t third = other_legal_word(second);
    word_t invalid = legal_word();
    word_t after[$];
    invalid.valid = 1'b0;
    // Steady pins, the same word before the reset: the stale sample would be
    // accepted a cycle early if it were not masked.
    after = '{first};
    reset_table_case("steady pins, the same word before", first, 1, after);
    after = '{second};
    reset_table_case("steady pins, another word before", first, 1, after);
    after = '{second};
    reset_table_case("steady pins, a longer reset", first, RESET_CYCLES, after);
    // Pins changing right after the reset: k follows the first repeat.
    after = '{first, second, third, first, first};
    reset_table_case("a new word in each of cycles 0 to 3", second, 1, after);
    after = '{first, second};
    reset_table_case("a change in cycle 1", first, 3, after);
    after = '{reserved_word(), first};
    reset_table_case("a reserved word in cycle 0", first, 1, after);
    // The pins settle on an invalid word: nothing pending, the mode UNKNOWN.
    after = '{first, invalid};
    reset_table_case("cfg_valid low after the reset", first, 1, after);
    after = '{reserved_word()};
    reset_table_case("a reserved word throughout", first, 2, after);
    // Two invalid words differ on the pins but not once normalised.
    after = '{invalid, reserved_word(), invalid};
    reset_table_case("invalid words of two kinds", first, 1, after);
  endtask

  // A legal mode write up to cycle k+2 leaves applied at the invalid word, so
  // W then comes in as a request; one from cycle k+3 discards it.
  task automatic directed_reset_and_mode_write();
    word_t first = legal_word();
    word_t fields = legal_word();
    stim_t stim;
    hold(first, 3);
    monitor_reset(first, 1);
    hold(first, 1);
    mode_write(first, fields);
    expect_mode("mode write in cycle 2 after reset", RES_KNOWN, fields);
    `CHECK("nothing pending after the early mode write", cfg_change_pending, 1'b0)
    run_cycle(quiet(first));
    `CHECK("W pending in cycle 4", cfg_change_pending, 1'b1)
    expect_mode("KNOWN in cycle 4", RES_KNOWN, fields);
    run_cycle(quiet(first));
    expect_mode("W applied over the early mode write", RES_CONFIG, first);
    fields = legal_word();
    monitor_reset(first, 1);
    hold(first, 3);
    `CHECK("W pending in cycle 4 before the late mode write", cfg_change_pending, 1'b1)
    mode_write(first, fields);
    `CHECK("the mode write in cycle 4 discards W", cfg_change_pending, 1'b0)
    hold(first, 6);
    expect_mode("the late mode write stays", RES_KNOWN, fields);
    // A device reset before cycle k+3 takes the invalid word; W follows.
    monitor_reset(first, 1);
    hold(first, 1);
    stim = quiet(first);
    stim.dev_reset = 1'b1;
    run_cycle(stim);
    expect_mode("device reset in cycle 2 after reset", RES_UNKNOWN, first);
    hold(first, 2);
    expect_mode("W applied after the device reset", RES_CONFIG, first);
  endtask

  // Pin words that change rarely, held for random lengths, sometimes skewed
  // field by field; mode writes, live work and resets at random.
  task automatic random_phase();
    word_t target = legal_word();
    word_t pins = target;
    int    live_left = 0;
    logic  live_level = 1'b0;
    int    reset_left = 0;
    for (int index = 0; index < RANDOM_CYCLES; index++) begin
      stim_t stim;
      int    pick = $urandom_range(999, 0);
      if (pick < 8) begin
        case ($urandom_range(
            3, 0
        ))
          0: target = reserved_word();
          1: begin
            target = legal_word();
            target.valid = 1'b0;
          end
          default: target = legal_word();
        endcase
      end
      // Each field of the pins follows the target with its own skew.
      if ($urandom_range(1, 0) == 0) pins.valid = target.valid;
      if ($urandom_range(1, 0) == 0) pins.bl = target.bl;
      if ($urandom_range(1, 0) == 0) pins.rl = target.rl;
      if ($urandom_range(1, 0) == 0) pins.wl = target.wl;
      // Live work comes in runs, so that requests both wait and drain.
      if (live_left == 0) begin
        live_left  = $urandom_range(40, 1);
        live_level = ($urandom_range(1, 0) == 0);
      end
      live_left--;
      stim = quiet(pins, live_level);
      pick = $urandom_range(999, 0);
      if (pick < 15) begin
        stim.mr0_legal = 1'b1;
        stim.any_live_next = 1'b0;
        stim.bl = 3'($urandom_range(4, 1));
        stim.rl = 4'($urandom_range(15, 2));
        stim.wl = 4'($urandom_range(15, 1));
      end else if (pick < 30) begin
        stim.mode_illegal = 1'b1;
        stim.bl = 3'($urandom);
        stim.rl = 4'($urandom);
        stim.wl = 4'($urandom);
      end else if (pick < 34) begin
        stim.dev_reset = 1'b1;
        stim.any_live_next = 1'b0;
      end
      if ((reset_left == 0) && ($urandom_range(1999, 0) == 0)) reset_left = $urandom_range(10, 1);
      if (reset_left > 0) begin
        stim.rst_n = 1'b0;
        reset_left--;
      end
      run_cycle(stim);
    end
  endtask

  task automatic require_coverage();
    int missing = 0;
    if (cov_applied_config == 0) missing++;
    if (cov_applied_invalid_from_config == 0) missing++;
    if (cov_applied_invalid_from_known == 0) missing++;
    if (cov_held_by_live == 0) missing++;
    if (cov_discarded_by_write == 0) missing++;
    if (cov_illegal_overridden == 0) missing++;
    if (cov_illegal_to_unknown == 0) missing++;
    if (cov_reset_valid == 0) missing++;
    if (cov_reset_invalid == 0) missing++;
    if (cov_stale_masked == 0) missing++;
    if (cov_table_cases == 0) missing++;
    if (cov_dev_reset_valid == 0) missing++;
    if (cov_dev_reset_invalid == 0) missing++;
    if (cov_dev_reset_pending == 0) missing++;
    `CHECK("stimulus coverage holes", missing, 0)
  endtask

  initial begin
    word_t start_word;
    stim_t power_up;
    word_t power_up_after[$];
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    start_word = legal_word();
    // Power-up: the monitor reset is sampled at the first edge only, with
    // every unreset flop at its power-up value, and the pins change at once.
    power_up = quiet(start_word);
    power_up.rst_n = 1'b0;
    apply(power_up);
    sync_in_wide = '0;
    sync_in_one  = 1'b0;
    @(posedge clk);
    model_clock(power_up);
    #1;
    power_up_after = '{start_word, other_legal_word(start_word), start_word};
    reset_table_case_after_power_up(power_up_after);
    directed_reset_table();
    directed_reset_and_mode_write();
    directed_filter_timing();
    directed_pending_hold();
    directed_write_discards();
    directed_illegal_write();
    directed_invalid_words();
    directed_resets();
    random_phase();
    require_coverage();
    if ((errors == 0) && (checks > 0)) begin
      $display("TEST PASSED: tb_dcm_mode_state checks=%0d", checks);
      $finish;
    end else begin
      $display("TEST FAILED: tb_dcm_mode_state errors=%0d checks=%0d", errors, checks);
      $fatal(1);
    end
  end

endmodule

// The check macro belongs to this bench only.
`undef CHECK
