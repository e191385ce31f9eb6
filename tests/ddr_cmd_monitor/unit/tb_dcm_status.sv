// Unit bench for dcm_status: per class pulse, sticky flag and saturating
// counter, report and unjudged counters, first-error capture, the consistency
// pin and bank, clear_sticky against same-cycle events, and the time stamp.
module tb_dcm_status #(
    parameter int BA_W  = 4,
    parameter int TS_W  = 16,
    parameter int CNT_W = 16
);

  localparam int MAX_ERRORS_SHOWN = 20;
  localparam int RANDOM_CYCLES = 30000;
  localparam int CLASSES = 5;
  localparam int COUNTERS = 8;
  // Saturation is reached by counting, one event per cycle.
  localparam int MAX_CNT_W_RUN = 18;
  localparam int SATURATE_CYCLES = (1 << ((CNT_W > MAX_CNT_W_RUN) ? 1 : CNT_W)) + 4;
  localparam int WATCHDOG_CYCLES = 2 * SATURATE_CYCLES + 100000;

  // Error classes and counter order, from the specification.
  localparam int C_ILLEGAL_CMD = 0;
  localparam int C_ORPHAN_DATA = 1;
  localparam int C_OVERFLOW = 2;
  localparam int C_DATA_INCOMPLETE = 3;
  localparam int C_DIVERGENCE = 4;
  localparam int N_COMPLETED = 5;
  localparam int N_ABANDONED = 6;
  localparam int N_UNJUDGED = 7;
  localparam logic [CNT_W-1:0] CNT_MAX = '1;

  // What the bench drives in one S1 cycle.
  typedef struct packed {
    logic            rst_n;
    logic            clear;
    logic [BA_W-1:0] cmd_bank;
    logic            illegal;
    logic            conflict;
    logic            orphan;
    logic            overflow;
    logic            incomplete;
    logic [BA_W-1:0] incomplete_bank;
    logic            divergence;
    logic [BA_W-1:0] divergence_bank;
    logic            rpt_load;
    logic            rpt_abandoned;
    logic            unjudged;
  } stim_t;

  logic             clk;
  logic             rst_n;
  logic             clear_sticky;
  logic [ BA_W-1:0] cmd_bank;
  logic             illegal_evt;
  logic             conflict_evt;
  logic             orphan_evt;
  logic             overflow_evt;
  logic             incomplete_evt;
  logic [ BA_W-1:0] incomplete_bank;
  logic             divergence_evt;
  logic [ BA_W-1:0] divergence_bank;
  logic             rpt_load;
  logic             rpt_abandoned;
  logic             unjudged_evt;
  wire  [ TS_W-1:0] ts_now;
  wire  [      4:0] err_pulse;
  wire  [      4:0] err_sticky;
  wire  [CNT_W-1:0] illegal_cmd_count;
  wire  [CNT_W-1:0] orphan_data_count;
  wire  [CNT_W-1:0] overflow_count;
  wire  [CNT_W-1:0] data_incomplete_count;
  wire  [CNT_W-1:0] divergence_count;
  wire  [CNT_W-1:0] completed_count;
  wire  [CNT_W-1:0] abandoned_count;
  wire  [CNT_W-1:0] unjudged_strobe_count;
  wire              first_err_valid;
  wire  [      2:0] first_err_class;
  wire  [ BA_W-1:0] first_err_bank;
  wire  [ TS_W-1:0] first_err_ts;
  wire              consistency_err;
  wire  [ BA_W-1:0] consistency_bank;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  dcm_status #(
      .BA_W (BA_W),
      .TS_W (TS_W),
      .CNT_W(CNT_W)
  ) dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .clear_sticky         (clear_sticky),
      .cmd_bank             (cmd_bank),
      .illegal_evt          (illegal_evt),
      .conflict_evt         (conflict_evt),
      .orphan_evt           (orphan_evt),
      .overflow_evt         (overflow_evt),
      .incomplete_evt       (incomplete_evt),
      .incomplete_bank      (incomplete_bank),
      .divergence_evt       (divergence_evt),
      .divergence_bank      (divergence_bank),
      .rpt_load             (rpt_load),
      .rpt_abandoned        (rpt_abandoned),
      .unjudged_evt         (unjudged_evt),
      .ts_now               (ts_now),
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
      .consistency_bank     (consistency_bank)
  );

  int unsigned             seed;
  int                      checks = 0;
  int                      errors = 0;
  int                      cycle = 0;
  bit                      model_known = 1'b0;
  // Model registers.
  logic        [ TS_W-1:0] ts_model;
  logic        [      4:0] pulse_model;
  logic        [      4:0] sticky_model;
  logic        [CNT_W-1:0] count_model              [COUNTERS];
  logic                    first_valid_model;
  logic        [      2:0] first_class_model;
  logic        [ BA_W-1:0] first_bank_model;
  logic        [ TS_W-1:0] first_ts_model;
  logic        [ BA_W-1:0] cons_bank_model;
  // Stimulus coverage, required complete at the end.
  int                      cov_saturated            [COUNTERS];
  int                      cov_first_class          [ CLASSES];
  int                      cov_clear_with_event = 0;
  int                      cov_clear_recapture = 0;
  int                      cov_ts_wrap = 0;
  int                      cov_mid_reset = 0;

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
    $display("TEST FAILED: tb_dcm_status watchdog after %0d cycles", WATCHDOG_CYCLES);
    $fatal(1);
  end

  // Both helpers take the whole stimulus word and read only their fields.
  /* verilator lint_off UNUSEDSIGNAL */
  // The classes raised in this S1 cycle; a window overlap is an illegal
  // command, so both inputs feed class 0 with one count per cycle.
  function automatic logic [4:0] raised_classes(input stim_t stim);
    logic [4:0] raised;
    raised[C_ILLEGAL_CMD]     = stim.illegal || stim.conflict;
    raised[C_ORPHAN_DATA]     = stim.orphan;
    raised[C_OVERFLOW]        = stim.overflow;
    raised[C_DATA_INCOMPLETE] = stim.incomplete;
    raised[C_DIVERGENCE]      = stim.divergence;
    return raised;
  endfunction

  function automatic logic [BA_W-1:0] class_bank(input stim_t stim, input int error_class);
    case (error_class)
      C_ILLEGAL_CMD, C_OVERFLOW: return stim.cmd_bank;
      C_DATA_INCOMPLETE: return stim.incomplete_bank;
      C_DIVERGENCE: return stim.divergence_bank;
      default: return '0;
    endcase
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [CNT_W-1:0] saturating_add(input logic [CNT_W-1:0] base,
                                                      input logic increment);
    if (!increment) return base;
    return (base == CNT_MAX) ? CNT_MAX : base + 1'b1;
  endfunction

  // The model at the edge that ends the cycle of 'stim'.
  task automatic model_clock(input stim_t stim);
    logic [         4:0] raised = raised_classes(stim);
    logic [COUNTERS-1:0] increments;
    logic                first_base;
    logic                cons_base;
    if (!stim.rst_n) begin
      ts_model     = '0;
      pulse_model  = '0;
      sticky_model = '0;
      for (int index = 0; index < COUNTERS; index++) count_model[index] = '0;
      first_valid_model = 1'b0;
      first_class_model = '0;
      first_bank_model  = '0;
      first_ts_model    = '0;
      cons_bank_model   = '0;
      model_known       = 1'b1;
      return;
    end
    increments = {
      stim.unjudged,
      stim.rpt_load && stim.rpt_abandoned,
      stim.rpt_load && !stim.rpt_abandoned,
      raised
    };
    first_base = stim.clear ? 1'b0 : first_valid_model;
    cons_base = stim.clear ? 1'b0 : sticky_model[C_DIVERGENCE];
    if (stim.clear) begin
      if (raised != '0) cov_clear_with_event++;
      if (first_valid_model && (raised != '0)) cov_clear_recapture++;
      sticky_model = '0;
      for (int index = 0; index < COUNTERS; index++) count_model[index] = '0;
      first_valid_model = 1'b0;
      first_class_model = '0;
      first_bank_model  = '0;
      first_ts_model    = '0;
      cons_bank_model   = '0;
    end
    for (int index = 0; index < COUNTERS; index++) begin
      count_model[index] = saturating_add(count_model[index], increments[index]);
      if (count_model[index] == CNT_MAX) cov_saturated[index]++;
    end
    if (!first_base && (raised != '0)) begin
      for (int error_class = CLASSES - 1; error_class >= 0; error_class--) begin
        if (raised[error_class]) begin
          first_class_model = 3'(error_class);
          first_bank_model  = class_bank(stim, error_class);
        end
      end
      first_valid_model = 1'b1;
      first_ts_model    = ts_model;
      cov_first_class[first_class_model]++;
    end
    if (!cons_base && stim.divergence) cons_bank_model = stim.divergence_bank;
    sticky_model = sticky_model | raised;
    pulse_model  = raised;
    if (ts_model == '1) cov_ts_wrap++;
    ts_model = ts_model + 1'b1;
  endtask

  task automatic check_outputs();
    if (!model_known) return;
    `CHECK("ts_now", ts_now, ts_model)
    `CHECK("err_pulse", err_pulse, pulse_model)
    `CHECK("err_sticky", err_sticky, sticky_model)
    `CHECK("illegal_cmd_count", illegal_cmd_count, count_model[C_ILLEGAL_CMD])
    `CHECK("orphan_data_count", orphan_data_count, count_model[C_ORPHAN_DATA])
    `CHECK("overflow_count", overflow_count, count_model[C_OVERFLOW])
    `CHECK("data_incomplete_count", data_incomplete_count, count_model[C_DATA_INCOMPLETE])
    `CHECK("divergence_count", divergence_count, count_model[C_DIVERGENCE])
    `CHECK("completed_count", completed_count, count_model[N_COMPLETED])
    `CHECK("abandoned_count", abandoned_count, count_model[N_ABANDONED])
    `CHECK("unjudged_strobe_count", unjudged_strobe_count, count_model[N_UNJUDGED])
    `CHECK("first_err_valid", first_err_valid, first_valid_model)
    `CHECK("first_err_class", first_err_class, first_class_model)
    `CHECK("first_err_bank", first_err_bank, first_bank_model)
    `CHECK("first_err_ts", first_err_ts, first_ts_model)
    `CHECK("consistency_err", consistency_err, sticky_model[C_DIVERGENCE])
    `CHECK("consistency_bank", consistency_bank, cons_bank_model)
  endtask

  task automatic apply(input stim_t stim);
    rst_n           = stim.rst_n;
    clear_sticky    = stim.clear;
    cmd_bank        = stim.cmd_bank;
    illegal_evt     = stim.illegal;
    conflict_evt    = stim.conflict;
    orphan_evt      = stim.orphan;
    overflow_evt    = stim.overflow;
    incomplete_evt  = stim.incomplete;
    incomplete_bank = stim.incomplete_bank;
    divergence_evt  = stim.divergence;
    divergence_bank = stim.divergence_bank;
    rpt_load        = stim.rpt_load;
    rpt_abandoned   = stim.rpt_abandoned;
    unjudged_evt    = stim.unjudged;
  endtask

  // One cycle: drive 1 after the edge, check just before the next edge, then
  // advance the model at that edge.
  task automatic run_cycle(input stim_t stim);
    apply(stim);
    #8;
    check_outputs();
    @(posedge clk);
    model_clock(stim);
    cycle++;
    #1;
  endtask

  // A cycle with no event; the bank inputs carry noise that must not matter.
  function automatic stim_t idle();
    stim_t stim = '0;
    stim.rst_n = 1'b1;
    stim.cmd_bank = BA_W'($urandom);
    stim.incomplete_bank = BA_W'($urandom);
    stim.divergence_bank = BA_W'($urandom);
    stim.rpt_abandoned = 1'($urandom);
    return stim;
  endfunction

  // A cycle raising one class; 'variant' picks illegal, conflict or both for
  // class 0.
  function automatic stim_t raise(input int error_class, input int variant = 0);
    stim_t stim = idle();
    case (error_class)
      C_ILLEGAL_CMD: begin
        stim.illegal  = (variant != 1);
        stim.conflict = (variant != 0);
      end
      C_ORPHAN_DATA: stim.orphan = 1'b1;
      C_OVERFLOW: stim.overflow = 1'b1;
      C_DATA_INCOMPLETE: stim.incomplete = 1'b1;
      default: stim.divergence = 1'b1;
    endcase
    return stim;
  endfunction

  function automatic stim_t everything();
    stim_t stim = idle();
    stim.illegal = 1'b1;
    stim.conflict = 1'b1;
    stim.orphan = 1'b1;
    stim.overflow = 1'b1;
    stim.incomplete = 1'b1;
    stim.divergence = 1'b1;
    stim.unjudged = 1'b1;
    stim.rpt_load = 1'b1;
    return stim;
  endfunction

  task automatic monitor_reset(input int cycles);
    stim_t stim = everything();
    stim.rst_n = 1'b0;
    stim.clear = 1'b1;
    repeat (cycles) run_cycle(stim);
  endtask

  task automatic clear_all();
    stim_t stim = idle();
    stim.clear = 1'b1;
    run_cycle(stim);
  endtask

  task automatic expect_first(input string what, input logic [2:0] error_class,
                              input logic [BA_W-1:0] bank);
    `CHECK({what, ": first_err_valid"}, first_err_valid, 1'b1)
    `CHECK({what, ": first_err_class"}, first_err_class, error_class)
    `CHECK({what, ": first_err_bank"}, first_err_bank, bank)
  endtask

  // Each class alone: pulse for one cycle, sticky held, one count, captured
  // as first error with its bank rule; a second event does not displace it.
  task automatic directed_classes();
    for (int error_class = 0; error_class < CLASSES; error_class++) begin
      for (int variant = 0; variant < ((error_class == C_ILLEGAL_CMD) ? 3 : 1); variant++) begin
        stim_t            stim = raise(error_class, variant);
        logic  [BA_W-1:0] bank;
        logic  [TS_W-1:0] stamp = ts_now;
        clear_all();
        stamp = ts_now;
        bank  = (error_class == C_ORPHAN_DATA) ? '0 :
                (error_class == C_DATA_INCOMPLETE) ? stim.incomplete_bank :
                (error_class == C_DIVERGENCE) ? stim.divergence_bank : stim.cmd_bank;
        run_cycle(stim);
        `CHECK("pulse after one event", err_pulse, 5'(1 << error_class))
        `CHECK("sticky after one event", err_sticky, 5'(1 << error_class))
        expect_first("first error of one event", 3'(error_class), bank);
        `CHECK("first_err_ts of one event", first_err_ts, stamp)
        run_cycle(idle());
        `CHECK("pulse one cycle later", err_pulse, 5'd0)
        `CHECK("sticky one cycle later", err_sticky, 5'(1 << error_class))
        run_cycle(raise((error_class + 1) % CLASSES));
        expect_first("first error kept", 3'(error_class), bank);
        run_cycle(idle());
      end
    end
    for (int index = 0; index < 8; index++) begin
      stim_t stim = idle();
      stim.rpt_load = 1'b1;
      stim.rpt_abandoned = index[0];
      stim.unjudged = index[1];
      run_cycle(stim);
    end
  endtask

  // Several classes in one cycle: the lowest index is captured, each with its
  // own bank rule.
  task automatic directed_priority();
    for (int mask = 1; mask < (1 << CLASSES); mask++) begin
      stim_t stim = idle();
      clear_all();
      stim.illegal    = mask[C_ILLEGAL_CMD];
      stim.orphan     = mask[C_ORPHAN_DATA];
      stim.overflow   = mask[C_OVERFLOW];
      stim.incomplete = mask[C_DATA_INCOMPLETE];
      stim.divergence = mask[C_DIVERGENCE];
      run_cycle(stim);
      run_cycle(idle());
    end
  endtask

  // clear_sticky in the same cycle as events: the events are taken afresh.
  task automatic directed_clear();
    stim_t stim;
    // A divergence at a clear while the pin is already set: captured afresh.
    run_cycle(everything());
    stim = raise(C_DIVERGENCE);
    stim.divergence_bank = ~consistency_bank;
    stim.clear = 1'b1;
    run_cycle(stim);
    `CHECK("consistency_err set at the clear", consistency_err, 1'b1)
    `CHECK("consistency_bank taken at the clear", consistency_bank, stim.divergence_bank)
    expect_first("first error taken afresh at the clear", 3'(C_DIVERGENCE), stim.divergence_bank);
    stim = raise(C_DIVERGENCE);
    stim.divergence_bank = ~consistency_bank;
    run_cycle(stim);
    `CHECK("consistency_bank keeps the first", consistency_bank, ~stim.divergence_bank)
    run_cycle(everything());
    run_cycle(everything());
    stim = raise(C_OVERFLOW);
    stim.clear = 1'b1;
    run_cycle(stim);
    `CHECK("pulse of an event at a clear", err_pulse, 5'(1 << C_OVERFLOW))
    `CHECK("sticky after a clear with an event", err_sticky, 5'(1 << C_OVERFLOW))
    `CHECK("count after a clear with an event", overflow_count, CNT_W'(1))
    `CHECK("other count after the clear", illegal_cmd_count, CNT_W'(0))
    `CHECK("consistency_err cleared", consistency_err, 1'b0)
    `CHECK("consistency_bank cleared", consistency_bank, BA_W'(0))
    expect_first("first error taken at the clear", 3'(C_OVERFLOW), stim.cmd_bank);
    stim = idle();
    stim.clear = 1'b1;
    stim.rpt_load = 1'b1;
    stim.unjudged = 1'b1;
    run_cycle(stim);
    `CHECK("sticky after a clear without an event", err_sticky, 5'd0)
    `CHECK("first error after a clear without an event", first_err_valid, 1'b0)
    `CHECK("unjudged count taken at the clear", unjudged_strobe_count, CNT_W'(1))
    repeat (3) run_cycle(idle());
  endtask

  // Every counter driven every cycle until it saturates, then beyond; the
  // time stamp wraps on the way when TS_W is no wider than CNT_W.
  task automatic directed_saturation();
    stim_t stim;
    if (CNT_W > MAX_CNT_W_RUN) begin
      $display("TEST FAILED: tb_dcm_status cannot reach saturation at CNT_W=%0d", CNT_W);
      $fatal(1);
    end
    clear_all();
    for (int index = 0; index < 2 * SATURATE_CYCLES; index++) begin
      stim = everything();
      stim.rpt_abandoned = (index >= SATURATE_CYCLES);
      run_cycle(stim);
    end
    `CHECK("illegal count saturated", illegal_cmd_count, CNT_MAX)
    `CHECK("abandoned count saturated", abandoned_count, CNT_MAX)
    clear_all();
    `CHECK("count cleared after saturation", illegal_cmd_count, CNT_W'(0))
  endtask

  // Monitor reset: the time stamp restarts at 0 and counts every edge.
  task automatic directed_timestamp();
    monitor_reset(2);
    `CHECK("ts after reset", ts_now, TS_W'(0))
    run_cycle(idle());
    `CHECK("ts one edge after reset", ts_now, TS_W'(1))
    repeat (5) run_cycle(idle());
    `CHECK("ts six edges after reset", ts_now, TS_W'(6))
    run_cycle(raise(C_ORPHAN_DATA));
    `CHECK("first_err_ts stamps the S1 cycle", first_err_ts, TS_W'(6))
  endtask

  task automatic random_phase();
    int reset_left = 0;
    for (int index = 0; index < RANDOM_CYCLES; index++) begin
      stim_t stim = idle();
      stim.illegal    = ($urandom_range(9, 0) == 0);
      stim.conflict   = ($urandom_range(19, 0) == 0);
      stim.orphan     = ($urandom_range(9, 0) == 0);
      stim.overflow   = ($urandom_range(14, 0) == 0);
      stim.incomplete = ($urandom_range(14, 0) == 0);
      stim.divergence = ($urandom_range(29, 0) == 0);
      stim.rpt_load   = ($urandom_range(2, 0) == 0);
      stim.unjudged   = ($urandom_range(5, 0) == 0);
      stim.clear      = ($urandom_range(39, 0) == 0);
      if ((reset_left == 0) && ($urandom_range(999, 0) == 0)) begin
        reset_left = $urandom_range(3, 1);
        cov_mid_reset++;
      end
      if (reset_left > 0) begin
        stim.rst_n = 1'b0;
        reset_left--;
      end
      run_cycle(stim);
    end
  endtask

  task automatic require_coverage();
    int missing = 0;
    for (int index = 0; index < COUNTERS; index++) if (cov_saturated[index] == 0) missing++;
    for (int index = 0; index < CLASSES; index++) if (cov_first_class[index] == 0) missing++;
    if (cov_clear_with_event == 0) missing++;
    if (cov_clear_recapture == 0) missing++;
    if ((TS_W <= CNT_W) && (cov_ts_wrap == 0)) missing++;
    if (cov_mid_reset == 0) missing++;
    `CHECK("stimulus coverage holes", missing, 0)
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    apply(idle());
    rst_n = 1'b0;
    @(posedge clk);
    #1;
    monitor_reset(3);
    directed_timestamp();
    directed_classes();
    directed_priority();
    directed_clear();
    directed_saturation();
    directed_timestamp();
    random_phase();
    require_coverage();
    if ((errors == 0) && (checks > 0)) begin
      $display("TEST PASSED: tb_dcm_status checks=%0d", checks);
      $finish;
    end else begin
      $display("TEST FAILED: tb_dcm_status errors=%0d checks=%0d", errors, checks);
      $fatal(1);
    end
  end

endmodule

// The check macro belongs to this bench only.
`undef CHECK
