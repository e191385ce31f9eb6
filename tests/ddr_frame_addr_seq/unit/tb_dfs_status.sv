// Unit bench for dfs_status: pulses, sticky flags and saturating counters per
// class, the transfer and claim counters, the first-error capture with the
// lowest class of its cycle, and clear_sticky taking in the events of its own
// cycle; directed cases, then random legal event patterns against a model.
module tb_dfs_status #(
    parameter int STREAMS = 4,
    parameter int ADDR_W  = 30,
    parameter int TS_W    = 16,
    parameter int CNT_W   = 16
);
  localparam int MAX_SHOWN = 20;
  localparam int WATCHDOG_CYCLES = 200000;
  localparam int RANDOM_CYCLES = 40000;
  localparam int OUTPUTS = 10;
  localparam int CLASSES = 6;
  localparam longint CNT_MAX = (longint'(1) << CNT_W) - 1;
  // Counters are driven to saturation where that takes fewer cycles than this.
  localparam longint SAT_CYCLES = 70000;
  // Class codes of the specification.
  localparam int C_CONFIG = 0;
  localparam int C_JUMP = 1;
  localparam int C_SHORT = 2;
  localparam int C_LOST = 3;
  localparam int C_BURST = 4;
  localparam int C_UNPLACED = 5;

  logic               clk;
  logic               rst_n;
  logic               clear_sticky;
  logic               config_evt;
  logic [        2:0] config_stream;
  logic [ ADDR_W-1:0] config_base;
  logic [STREAMS-1:0] claim;
  logic [STREAMS-1:0] jump_flat;
  logic [STREAMS-1:0] short_flat;
  logic [STREAMS-1:0] lost_flat;
  logic [STREAMS-1:0] burst_flat;
  logic               unplaced_evt;
  logic               match_valid;
  logic [ ADDR_W-1:0] match_addr;
  logic [   TS_W-1:0] match_issue_ts;
  logic [   TS_W-1:0] match_end_ts;
  wire  [        5:0] err_pulse;
  wire  [        5:0] err_sticky;
  wire  [  CNT_W-1:0] config_count;
  wire  [  CNT_W-1:0] jump_count;
  wire  [  CNT_W-1:0] short_frame_count;
  wire  [  CNT_W-1:0] lost_count;
  wire  [  CNT_W-1:0] burst_count;
  wire  [  CNT_W-1:0] unplaced_count;
  wire  [  CNT_W-1:0] txn_count;
  wire  [  CNT_W-1:0] claimed_count;
  wire                first_err_valid;
  wire  [        2:0] first_err_class;
  wire  [        2:0] first_err_stream;
  wire  [ ADDR_W-1:0] first_err_addr;
  wire  [   TS_W-1:0] first_err_issue_ts;
  wire  [   TS_W-1:0] first_err_end_ts;
  wire  [  CNT_W-1:0] count_out          [CLASSES];

  assign count_out[C_CONFIG] = config_count;
  assign count_out[C_JUMP] = jump_count;
  assign count_out[C_SHORT] = short_frame_count;
  assign count_out[C_LOST] = lost_count;
  assign count_out[C_BURST] = burst_count;
  assign count_out[C_UNPLACED] = unplaced_count;

  dfs_status #(
      .STREAMS(STREAMS),
      .ADDR_W (ADDR_W),
      .TS_W   (TS_W),
      .CNT_W  (CNT_W)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .clear_sticky      (clear_sticky),
      .config_evt        (config_evt),
      .config_stream     (config_stream),
      .config_base       (config_base),
      .claim             (claim),
      .jump_flat         (jump_flat),
      .short_flat        (short_flat),
      .lost_flat         (lost_flat),
      .burst_flat        (burst_flat),
      .unplaced_evt      (unplaced_evt),
      .match_valid       (match_valid),
      .match_addr        (match_addr),
      .match_issue_ts    (match_issue_ts),
      .match_end_ts      (match_end_ts),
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

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  int unsigned seed;
  int checks = 0;
  int errors = 0;
  int cycle = 0;
  int evals[OUTPUTS];
  // Model.
  bit m_attached;
  bit m_pulse[CLASSES];
  bit m_sticky[CLASSES];
  longint m_count[CLASSES];
  longint m_txn;
  longint m_claimed;
  bit m_first_valid;
  bit [2:0] m_first_class;
  bit [2:0] m_first_stream;
  bit [ADDR_W-1:0] m_first_addr;
  bit [TS_W-1:0] m_first_issue;
  bit [TS_W-1:0] m_first_end;
  // Stimulus coverage.
  int cov_class[CLASSES];
  int cov_saturated[CLASSES + 2];
  int cov_clear_with_event = 0;
  int cov_two_classes = 0;  // CONFIG with a transfer class, JUMP with BURST

  `define CHECK(IDX, NAME, GOT, EXP) \
    begin \
      checks++; \
      evals[IDX]++; \
      if ((GOT) !== (EXP)) begin \
        errors++; \
        if (errors <= MAX_SHOWN) \
          $display("[%0d] MISMATCH %s: got 0x%0h expected 0x%0h", cycle, NAME, GOT, EXP); \
      end \
    end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("TEST FAILED: tb_dfs_status watchdog after %0d cycles", WATCHDOG_CYCLES);
    $fatal(1, "watchdog");
  end

  function automatic longint sat(longint value);
    return value > CNT_MAX ? CNT_MAX : value;
  endfunction

  task automatic step();
    bit raised[CLASSES];
    // Stream indices: only their low bits are read.
    /* verilator lint_off UNUSEDSIGNAL */
    int claimer = 0;
    /* verilator lint_on UNUSEDSIGNAL */
    bit any_judged = 0;
    #4;
    raised[C_CONFIG] = config_evt;
    raised[C_JUMP] = |jump_flat;
    raised[C_SHORT] = |short_flat;
    raised[C_LOST] = |lost_flat;
    raised[C_BURST] = |burst_flat;
    raised[C_UNPLACED] = unplaced_evt;
    for (int s = 0; s < STREAMS; s++) if (claim[s]) claimer = s;
    for (int k = 0; k < C_UNPLACED; k++) if (raised[k]) any_judged = 1;
    if (m_attached) begin
      for (int k = 0; k < CLASSES; k++) begin
        `CHECK(0, $sformatf("err_pulse[%0d]", k), err_pulse[k], m_pulse[k])
        `CHECK(1, $sformatf("err_sticky[%0d]", k), err_sticky[k], m_sticky[k])
        `CHECK(2, $sformatf("count[%0d]", k), count_out[k], CNT_W'(m_count[k]))
      end
      `CHECK(3, "txn_count", txn_count, CNT_W'(m_txn))
      `CHECK(4, "claimed_count", claimed_count, CNT_W'(m_claimed))
      `CHECK(5, "first_err_valid", first_err_valid, m_first_valid)
      `CHECK(6, "first_err_class", first_err_class, m_first_class)
      `CHECK(7, "first_err_stream", first_err_stream, m_first_stream)
      `CHECK(8, "first_err_addr", first_err_addr, m_first_addr)
      `CHECK(9, "first_err_stamps", {first_err_issue_ts, first_err_end_ts}, {m_first_issue,
                                                                             m_first_end})
      for (int k = 0; k < CLASSES; k++) if (m_count[k] == CNT_MAX) cov_saturated[k]++;
      if (m_txn == CNT_MAX) cov_saturated[CLASSES]++;
      if (m_claimed == CNT_MAX) cov_saturated[CLASSES+1]++;
    end
    if (rst_n && m_attached) begin
      foreach (raised[k]) if (raised[k]) cov_class[k]++;
      if (clear_sticky && any_judged) cov_clear_with_event++;
      if ((config_evt && claim != 0 && any_judged && !raised[C_CONFIG]) ||
          (config_evt && (raised[C_JUMP] || raised[C_SHORT] || raised[C_LOST] || raised[C_BURST])) ||
          (raised[C_JUMP] && raised[C_BURST]))
        cov_two_classes++;
    end
    @(posedge clk);
    cycle++;
    if (!rst_n) begin
      m_attached = 1;
      foreach (m_pulse[k]) begin
        m_pulse[k]  = 0;
        m_sticky[k] = 0;
        m_count[k]  = 0;
      end
      m_txn = 0;
      m_claimed = 0;
      m_first_valid = 0;
      m_first_class = 0;
      m_first_stream = 0;
      m_first_addr = 0;
      m_first_issue = 0;
      m_first_end = 0;
    end else begin
      for (int k = 0; k < CLASSES; k++) begin
        m_pulse[k]  = raised[k];
        m_sticky[k] = (clear_sticky ? 0 : m_sticky[k]) || raised[k];
        m_count[k]  = sat((clear_sticky ? 0 : m_count[k]) + (raised[k] ? 1 : 0));
      end
      m_txn = sat((clear_sticky ? 0 : m_txn) + (match_valid ? 1 : 0));
      m_claimed = sat((clear_sticky ? 0 : m_claimed) + (claim != 0 ? 1 : 0));
      if (clear_sticky) begin
        m_first_valid = 0;
        m_first_class = 0;
        m_first_stream = 0;
        m_first_addr = 0;
        m_first_issue = 0;
        m_first_end = 0;
      end
      if (!m_first_valid && any_judged) begin
        m_first_valid = 1;
        if (config_evt) begin
          m_first_class = 3'(C_CONFIG);
          m_first_stream = config_stream;
          m_first_addr = config_base;
          m_first_issue = 0;
          m_first_end = 0;
        end else begin
          for (int k = C_BURST; k >= C_JUMP; k--) if (raised[k]) m_first_class = 3'(k);
          m_first_stream = 3'(claimer);
          m_first_addr = match_addr;
          m_first_issue = match_issue_ts;
          m_first_end = match_end_ts;
        end
      end
    end
    #1;
  endtask

  task automatic quiet();
    clear_sticky = 0;
    config_evt = 0;
    config_stream = 0;
    config_base = 0;
    claim = 0;
    jump_flat = 0;
    short_flat = 0;
    lost_flat = 0;
    burst_flat = 0;
    unplaced_evt = 0;
    match_valid = 0;
  endtask

  // A transfer in S2 and its events, as the region match and the trackers
  // produce them: claimed by at most one stream, one position verdict at
  // most, BURST only on a complete transfer, UNPLACED never with a claim.
  /* verilator lint_off UNUSEDSIGNAL */
  task automatic transfer(int kind, int s);
    /* verilator lint_on UNUSEDSIGNAL */
    match_valid = 1;
    match_addr = ADDR_W'({$urandom, $urandom});
    match_issue_ts = TS_W'($urandom);
    match_end_ts = TS_W'($urandom);
    claim = 0;
    jump_flat = 0;
    short_flat = 0;
    lost_flat = 0;
    burst_flat = 0;
    unplaced_evt = 0;
    case (kind)
      0: ;  // not claimed
      1: claim[s] = 1;  // in order
      2: begin
        claim[s] = 1;
        jump_flat[s] = 1;
      end
      3: begin
        claim[s] = 1;
        short_flat[s] = 1;
      end
      4: begin
        claim[s] = 1;
        lost_flat[s] = 1;
      end
      5: begin
        claim[s] = 1;
        burst_flat[s] = 1;
      end
      6: begin
        claim[s] = 1;
        jump_flat[s] = 1;
        burst_flat[s] = 1;
      end
      7: begin
        claim[s] = 1;
        short_flat[s] = 1;
        burst_flat[s] = 1;
      end
      default: unplaced_evt = 1;
    endcase
  endtask

  /* verilator lint_off UNUSEDSIGNAL */
  task automatic config_event(int s);
    /* verilator lint_on UNUSEDSIGNAL */
    config_evt = 1;
    config_stream = 3'(s);
    config_base = ADDR_W'({$urandom, $urandom});
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    foreach (evals[i]) evals[i] = 0;
    foreach (cov_class[k]) cov_class[k] = 0;
    foreach (cov_saturated[k]) cov_saturated[k] = 0;
    m_attached = 0;
    rst_n = 0;
    quiet();
    transfer(2, 0);
    #1;
    repeat (3) step();
    rst_n = 1;
    quiet();
    step();
    // Each class alone, on each stream, then the first capture by lowest class.
    for (int s = 0; s < STREAMS; s++)
    for (int kind = 0; kind < 9; kind++) begin
      transfer(kind, s);
      step();
      quiet();
      step();
    end
    clear_sticky = 1;
    step();
    quiet();
    transfer(6, STREAMS - 1);  // JUMP and BURST: JUMP captured
    config_event(STREAMS - 1);  // with CONFIG in the same cycle: CONFIG wins
    step();
    quiet();
    transfer(4, 0);
    step();
    // The clear in the cycle of an error: the error wins.
    transfer(3, 0);
    clear_sticky = 1;
    step();
    quiet();
    step();
    // The clear the cycle after: cleared.
    transfer(2, 0);
    step();
    quiet();
    clear_sticky = 1;
    step();
    quiet();
    step();
    // UNPLACED alone is never captured.
    transfer(8, 0);
    step();
    quiet();
    step();
    // Saturation: every class and both transfer counters.
    for (longint i = 0; i <= 8 * (CNT_MAX + 2) && i < SAT_CYCLES; i++) begin
      transfer(2 + int'(i % 7), int'(i % longint'(STREAMS)));
      if (i % 3 == 0) config_event(int'(i % longint'(STREAMS)));
      step();
    end
    quiet();
    step();
    // Random.
    for (int i = 0; i < RANDOM_CYCLES; i++) begin
      quiet();
      if ($urandom_range(0, 2) != 0) transfer($urandom_range(0, 8), $urandom_range(0, STREAMS - 1));
      if ($urandom_range(0, 9) == 0) config_event($urandom_range(0, STREAMS - 1));
      clear_sticky = $urandom_range(0, 19) == 0;
      rst_n = $urandom_range(0, 999) != 0;
      step();
    end
    rst_n = 1;
    quiet();
    step();
    step();
    begin
      static string why = "";
      foreach (evals[i]) if (evals[i] == 0) why = {why, $sformatf(" output %0d never checked;", i)};
      foreach (cov_class[k])
      if (cov_class[k] == 0) why = {why, $sformatf(" class %0d never raised;", k)};
      if (8 * (CNT_MAX + 2) < SAT_CYCLES)
        foreach (cov_saturated[k])
        if (cov_saturated[k] == 0) why = {why, $sformatf(" counter %0d never saturated;", k)};
      if (cov_clear_with_event == 0) why = {why, " no clear with an event;"};
      if (cov_two_classes == 0) why = {why, " no two classes in one cycle;"};
      if (errors != 0) why = {why, $sformatf(" %0d mismatches;", errors)};
      $display("tb_dfs_status: %0d cycles, %0d checks, %0d clears with an event", cycle, checks,
               cov_clear_with_event);
      if (why == "") $display("TEST PASSED: tb_dfs_status checks=%0d", checks);
      else begin
        $display("TEST FAILED: tb_dfs_status%s", why);
        $fatal(1, "tb_dfs_status");
      end
    end
    $finish;
  end
endmodule
