// Unit bench for dfs_region_match: the S1 compare against every enabled
// stream of the transfer's direction, the M registers, and in S2 the claim,
// next address, wrap, at-base, burst verdict, unplaced event and drop mask,
// and the unframed flag carried to S2; edges of regions and unframed transfers
// directed, then random regions and transfers against a model.
module tb_dfs_region_match #(
    parameter int STREAMS = 4,
    parameter int ADDR_W  = 30,
    parameter int TS_W    = 16
);
  localparam int END_W = ADDR_W + 1;
  localparam int MAX_SHOWN = 20;
  localparam int WATCHDOG_CYCLES = 100000;
  localparam int RANDOM_CYCLES = 30000;
  localparam int OUTPUTS = 13;
  // Encoding from the specification, kept apart from the RTL header.
  localparam logic [3:0] REASON_UNFRAMED = 4'd8;
  localparam longint SPACE = longint'(1) << ADDR_W;

  logic                      clk;
  logic                      rst_n;
  logic                      tap_valid;
  logic                      tap_outcome;
  logic                      tap_unframed;
  logic                      tap_dir;
  logic [        ADDR_W-1:0] tap_addr;
  logic                      tap_placed;
  logic                      tap_burst_known;
  logic [               2:0] tap_burst_len;
  logic [          TS_W-1:0] tap_issue_ts;
  logic [          TS_W-1:0] tap_end_ts;
  logic [       STREAMS-1:0] stream_enable;
  logic [       STREAMS-1:0] stream_dir;
  logic [STREAMS*ADDR_W-1:0] stream_base_flat;
  logic [ STREAMS*END_W-1:0] stream_end_flat;
  logic [     STREAMS*3-1:0] stream_burst_flat;
  logic [       STREAMS-1:0] active;
  logic                      applied;
  wire                       match_valid;
  wire  [        ADDR_W-1:0] match_addr;
  wire                       match_outcome;
  wire                       match_unframed;
  wire                       match_burst_ok;
  wire  [          TS_W-1:0] match_issue_ts;
  wire  [          TS_W-1:0] match_end_ts;
  wire  [       STREAMS-1:0] claim;
  wire  [        ADDR_W-1:0] match_next;
  wire                       match_wrap;
  wire                       match_at_base;
  wire                       unplaced_evt;
  wire  [       STREAMS-1:0] unplaced_drop;

  dfs_region_match #(
      .STREAMS(STREAMS),
      .ADDR_W (ADDR_W),
      .TS_W   (TS_W)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .tap_valid        (tap_valid),
      .tap_outcome      (tap_outcome),
      .tap_unframed     (tap_unframed),
      .tap_dir          (tap_dir),
      .tap_addr         (tap_addr),
      .tap_placed       (tap_placed),
      .tap_burst_known  (tap_burst_known),
      .tap_burst_len    (tap_burst_len),
      .tap_issue_ts     (tap_issue_ts),
      .tap_end_ts       (tap_end_ts),
      .stream_enable    (stream_enable),
      .stream_dir       (stream_dir),
      .stream_base_flat (stream_base_flat),
      .stream_end_flat  (stream_end_flat),
      .stream_burst_flat(stream_burst_flat),
      .active           (active),
      .applied          (applied),
      .match_valid      (match_valid),
      .match_addr       (match_addr),
      .match_outcome    (match_outcome),
      .match_unframed   (match_unframed),
      .match_burst_ok   (match_burst_ok),
      .match_issue_ts   (match_issue_ts),
      .match_end_ts     (match_end_ts),
      .claim            (claim),
      .match_next       (match_next),
      .match_wrap       (match_wrap),
      .match_at_base    (match_at_base),
      .unplaced_evt     (unplaced_evt),
      .unplaced_drop    (unplaced_drop)
  );

  // Addresses of the directed part around the region [64, 128), 8-beat bursts.
  longint tap_addr_list[10] = '{64, 120, 121, 127, 128, 63, 112, 116, 0, 96};

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  int unsigned            seed;
  int                     checks = 0;
  int                     errors = 0;
  int                     cycle = 0;
  int                     evals                                                      [OUTPUTS];
  // Model of the M registers.
  bit                     m_attached;
  bit                     m_valid;
  longint                 m_addr;
  bit                     m_outcome;
  bit                     m_unframed;
  bit                     m_placed;
  bit                     m_bknown;
  int                     m_code;
  bit          [TS_W-1:0] m_issue;
  bit          [TS_W-1:0] m_end;
  bit                     m_match                                                    [STREAMS];
  bit                     m_dmask                                                    [STREAMS];
  longint                 m_sbase                                                    [STREAMS];
  longint                 m_send                                                     [STREAMS];
  int                     m_scode                                                    [STREAMS];
  // Region table driven on the configuration inputs.
  longint                 base                                                       [STREAMS];
  longint                 len                                                        [STREAMS];
  // The check's verdict reaches `active` one edge after the registers, as
  // from dfs_config: a transfer is matched and claimed under one configuration.
  bit                     active_next                                                [STREAMS];
  // Stimulus coverage.
  int                     cov_claim                                                  [STREAMS];
  int                     cov_wrap = 0;
  int                     cov_at_base = 0;
  int                     cov_burst_bad = 0;
  int                     cov_drop = 0;
  int                     cov_no_match = 0;
  int                     cov_skipped = 0;  // next address not defined: not compared
  // Unframed transfers claimed, in the random part and in all.
  int                     cov_unframed_claim = 0;
  int                     cov_unframed_claim_random = 0;
  int                     cov_unframed_wrap = 0;
  bit                     in_random = 0;

  `define CHECK(IDX, NAME, GOT, EXP) \
    begin \
      checks++; \
      evals[IDX]++; \
      if ((GOT) !== (EXP)) begin \
        errors++; \
        if (errors <= MAX_SHOWN) begin \
          $display("[%0d] MISMATCH %s: got 0x%0h expected 0x%0h", cycle, NAME, GOT, EXP); \
          $display("  M: valid %0d addr 0x%0h placed %0d burst known %0d code %0d, %0d matches", \
                   m_valid, m_addr, m_placed, m_bknown, m_code, n_match); \
        end \
      end \
    end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("TEST FAILED: tb_dfs_region_match watchdog after %0d cycles", WATCHDOG_CYCLES);
    $fatal(1, "watchdog");
  end

  function automatic longint rnd(longint range);
    if (range <= 1) return 0;
    return longint'({$urandom, $urandom} % 64'(range));
  endfunction

  function automatic bit code_ok(int code);
    return code >= 1 && code <= 4;
  endfunction

  task automatic step();
    int     n_match = 0;
    // A stream index: only its low bits are read.
    /* verilator lint_off UNUSEDSIGNAL */
    int     which = 0;
    /* verilator lint_on UNUSEDSIGNAL */
    longint step_beats = 0;
    longint sbase = 0, send = 0, next_addr;
    bit wrap;
    bit defined = 1;
    bit unpl;
    #4;
    for (int s = 0; s < STREAMS; s++)
      if (m_match[s]) begin
        n_match++;
        which = s;
      end
    if (n_match == 1) begin
      sbase = m_sbase[which];
      send  = m_send[which];
      if (m_bknown) step_beats = longint'(1) << m_code;
      else if (code_ok(m_scode[which])) step_beats = longint'(1) << m_scode[which];
      else defined = 0;
    end else if (n_match > 1) defined = 0;
    next_addr = m_addr + step_beats;
    wrap = next_addr >= send;
    unpl = m_valid && !m_placed && applied;
    if (m_attached) begin
      `CHECK(0, "match_valid", match_valid, m_valid)
      for (int s = 0; s < STREAMS; s++) begin
        `CHECK(1, $sformatf("claim[%0d]", s), claim[s], m_valid && m_match[s] && active[s])
        `CHECK(2, $sformatf("unplaced_drop[%0d]", s), unplaced_drop[s],
               unpl && m_dmask[s] && active[s])
        if (claim[s]) cov_claim[s]++;
        // Counted on the unit's outputs: the directed part expects a number.
        if (claim[s] && match_unframed) begin
          cov_unframed_claim++;
          if (in_random) cov_unframed_claim_random++;
          if (match_wrap) cov_unframed_wrap++;
        end
      end
      `CHECK(3, "unplaced_evt", unplaced_evt, unpl)
      if (unpl && (unplaced_drop != 0)) cov_drop++;
      if (m_valid) begin
        `CHECK(4, "match_addr", match_addr, ADDR_W'(m_addr))
        `CHECK(5, "match_outcome", match_outcome, m_outcome)
        `CHECK(6, "match_issue_ts", match_issue_ts, m_issue)
        `CHECK(7, "match_end_ts", match_end_ts, m_end)
        `CHECK(12, "match_unframed", match_unframed, m_unframed)
        if (n_match <= 1) begin
          `CHECK(8, "match_burst_ok", match_burst_ok,
                 n_match == 1 && m_bknown && m_code == m_scode[which])
          if (n_match == 1 && !(m_bknown && m_code == m_scode[which])) cov_burst_bad++;
          `CHECK(9, "match_at_base", match_at_base, m_addr == sbase)
          if (n_match == 1 && m_addr == sbase) cov_at_base++;
        end
        if (defined) begin
          `CHECK(10, "match_wrap", match_wrap, wrap)
          `CHECK(11, "match_next", match_next, wrap ? ADDR_W'(sbase) : ADDR_W'(next_addr))
          if (n_match == 1 && wrap) cov_wrap++;
          if (n_match == 0) cov_no_match++;
        end else cov_skipped++;
      end
    end
    @(posedge clk);
    cycle++;
    if (!rst_n) begin
      m_attached = 1;
      m_valid = 0;
      m_addr = 0;
      m_outcome = 0;
      m_unframed = 0;
      m_placed = 0;
      m_bknown = 0;
      m_code = 0;
      m_issue = 0;
      m_end = 0;
      for (int s = 0; s < STREAMS; s++) begin
        m_match[s] = 0;
        m_dmask[s] = 0;
        m_sbase[s] = 0;
        m_send[s]  = 0;
        m_scode[s] = 0;
      end
    end else begin
      m_valid = tap_valid;
      m_addr = longint'(tap_addr);
      m_outcome = tap_outcome;
      m_unframed = tap_unframed;
      m_placed = tap_placed;
      m_bknown = tap_burst_known;
      m_code = int'(tap_burst_len);
      m_issue = tap_issue_ts;
      m_end = tap_end_ts;
      for (int s = 0; s < STREAMS; s++) begin
        longint b = longint'(stream_base_flat[s*ADDR_W+:ADDR_W]);
        longint e = longint'(stream_end_flat[s*END_W+:END_W]);
        m_dmask[s] = stream_enable[s] && stream_dir[s] == tap_dir;
        m_match[s] = m_dmask[s] && tap_placed && m_addr >= b && m_addr < e;
        m_sbase[s] = b;
        m_send[s]  = e;
        m_scode[s] = int'(stream_burst_flat[s*3+:3]);
      end
    end
    #1;
  endtask

  // A configuration as dfs_config would leave it: active streams legal and
  // disjoint; enabled streams that failed the check anything at all.
  task automatic random_cfg();
    longint slice = SPACE / longint'(STREAMS);
    for (int s = 0; s < STREAMS; s++) begin
      int code = 1 + int'(rnd(4));
      bit legal = $urandom_range(0, 4) != 0;
      stream_enable[s] = $urandom_range(0, 5) != 0;
      stream_dir[s] = 1'($urandom);
      len[s] = (1 + rnd(6)) << code;
      base[s] = longint'(s) * slice + rnd(slice - len[s]);
      if (!legal) begin
        if ($urandom_range(0, 1) == 0) code = int'(rnd(8));
        if ($urandom_range(0, 1) == 0) base[s] = base[(s+1)%STREAMS] + rnd(4);
      end
      stream_burst_flat[s*3+:3] = 3'(code);
      stream_base_flat[s*ADDR_W+:ADDR_W] = ADDR_W'(base[s]);
      stream_end_flat[s*END_W+:END_W] = END_W'(base[s] + len[s]);
      active_next[s] = stream_enable[s] && legal;
    end
    // An active stream never overlaps another enabled one.
    for (int s = 0; s < STREAMS; s++)
      for (int t = 0; t < STREAMS; t++)
        if (s != t && stream_enable[t] && base[s] < base[t] + len[t] && base[t] < base[s] + len[s]) begin
          active_next[s] = 0;
          active_next[t] = 0;
        end
  endtask

  // One cycle in which the configuration may change; `active` follows it
  // in the next cycle.
  task automatic cfg_step(bit change);
    if (change) begin
      random_cfg();
      step();
      foreach (active_next[s]) active[s] = active_next[s];
    end else step();
  endtask

  // The tap's unframed flag for a reason on the current outcome: abandoned
  // with reason UNFRAMED, never a complete transfer.
  task automatic set_reason(logic [3:0] reason);
    tap_unframed = tap_outcome && (reason == REASON_UNFRAMED);
  endtask

  // A transfer near or inside a random stream's region.
  task automatic random_txn();
    int     s = int'(rnd(longint'(STREAMS)));
    int     code = int'(stream_burst_flat[s*3+:3]);
    longint bt = code_ok(code) ? (longint'(1) << code) : 2;
    longint a;
    case (rnd(
        8
    ))
      0: a = base[s];
      1: a = base[s] + len[s] - bt;
      2: a = base[s] + len[s];
      3: a = base[s] - 1;
      4: a = rnd(SPACE);
      5: a = base[s] + len[s] - 1;
      default: a = base[s] + rnd(len[s]);
    endcase
    if (a < 0) a = 0;
    tap_valid = $urandom_range(0, 5) != 0;
    tap_addr = ADDR_W'(a);
    tap_dir = ($urandom_range(0, 3) == 0) ? !stream_dir[s] : stream_dir[s];
    tap_outcome = 1'($urandom);
    set_reason(($urandom_range(0, 2) == 0) ? REASON_UNFRAMED : 4'($urandom));
    tap_placed = $urandom_range(0, 7) != 0;
    tap_burst_known = $urandom_range(0, 4) != 0;
    tap_burst_len = ($urandom_range(0, 2) == 0) ? 3'($urandom) : 3'(code);
    // The tap's flag: known only for a code that is a length.
    if (!code_ok(int'(tap_burst_len))) tap_burst_known = 0;
    tap_issue_ts = TS_W'($urandom);
    tap_end_ts   = TS_W'($urandom);
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    foreach (evals[i]) evals[i] = 0;
    foreach (cov_claim[s]) cov_claim[s] = 0;
    m_attached = 0;
    rst_n = 0;
    applied = 0;
    random_cfg();
    foreach (active_next[s]) active[s] = active_next[s];
    random_txn();
    #1;
    repeat (3) step();
    rst_n = 1;
    // Before an apply: no unplaced event.
    tap_valid = 1;
    tap_placed = 0;
    step();
    applied = 1;
    // Directed, on stream 0 made active and alone: base, last beat, end,
    // a burst that wraps exactly and one that overshoots, unknown burst.
    random_cfg();
    tap_valid = 0;
    step();
    stream_enable = '0;
    stream_enable[0] = 1;
    active = '0;
    active[0] = 1;
    stream_burst_flat[2:0] = 3'd3;
    base[0] = 64;
    len[0] = 64;
    stream_base_flat[ADDR_W-1:0] = ADDR_W'(64);
    stream_end_flat[END_W-1:0] = END_W'(128);
    stream_dir[0] = 1;
    tap_dir = 1;
    tap_placed = 1;
    tap_outcome = 0;
    tap_unframed = 0;
    foreach (tap_addr_list[i]) begin
      tap_addr = ADDR_W'(tap_addr_list[i]);
      tap_burst_known = i % 3 != 2;
      tap_burst_len = (i % 4 == 1) ? 3'd4 : 3'd3;
      tap_valid = 1;
      step();
    end
    tap_valid = 0;
    step();
    step();
    // Unframed transfers on stream 0: at the base, one that wraps exactly,
    // back to back with a complete one of reason UNFRAMED (not unframed) and
    // an abandoned one of another reason; an unframed one without an address
    // (unplaced, never claimed); an unframed one in the other direction
    // (not claimed) and one not taken (the flag is only compared on a transfer).
    tap_burst_known = 1;
    tap_burst_len   = 3'd3;
    for (int i = 0; i < 8; i++) begin
      tap_valid = 1;
      tap_placed = 1;
      tap_dir = 1;
      case (i)
        0: begin
          tap_addr = ADDR_W'(64);
          tap_outcome = 1;
          set_reason(REASON_UNFRAMED);
        end
        1: begin
          tap_addr = ADDR_W'(120);
          tap_outcome = 1;
          set_reason(REASON_UNFRAMED);
        end
        2: begin
          tap_addr = ADDR_W'(72);
          tap_outcome = 0;
          set_reason(REASON_UNFRAMED);
        end
        3: begin
          tap_addr = ADDR_W'(80);
          tap_outcome = 1;
          set_reason(4'd5);
        end
        4: begin
          tap_addr = ADDR_W'(88);
          tap_outcome = 1;
          set_reason(REASON_UNFRAMED);
          tap_placed = 0;
        end
        5: begin
          tap_addr = ADDR_W'(96);
          tap_outcome = 1;
          set_reason(REASON_UNFRAMED);
          tap_dir = 0;
        end
        6: begin
          tap_addr = ADDR_W'(104);
          tap_outcome = 1;
          set_reason(REASON_UNFRAMED);
          tap_valid = 0;
        end
        default: begin
          tap_addr = ADDR_W'(112);
          tap_outcome = 1;
          set_reason(REASON_UNFRAMED);
        end
      endcase
      step();
    end
    tap_valid = 0;
    step();
    step();
    // Claimed and flagged: those at 64, 120 (which wraps) and 112.
    checks++;
    if (cov_unframed_claim != 3 || cov_unframed_wrap != 1) begin
      errors++;
      $display("[%0d] MISMATCH directed unframed claims %0d (expected 3), wraps %0d (expected 1)",
               cycle, cov_unframed_claim, cov_unframed_wrap);
    end
    // Random.
    in_random = 1;
    for (int i = 0; i < RANDOM_CYCLES; i++) begin
      random_txn();
      applied = $urandom_range(0, 15) != 0;
      rst_n   = $urandom_range(0, 999) != 0;
      cfg_step($urandom_range(0, 15) == 0);
    end
    in_random = 0;
    rst_n = 1;
    tap_valid = 0;
    step();
    step();
    begin
      static string why = "";
      foreach (evals[i]) if (evals[i] == 0) why = {why, $sformatf(" output %0d never checked;", i)};
      foreach (cov_claim[s])
      if (cov_claim[s] == 0) why = {why, $sformatf(" stream %0d never claimed;", s)};
      if (cov_wrap == 0) why = {why, " no wrap;"};
      if (cov_at_base == 0) why = {why, " no transfer at a base;"};
      if (cov_burst_bad == 0) why = {why, " no burst refused;"};
      if (cov_drop == 0) why = {why, " no unplaced drop;"};
      if (cov_no_match == 0) why = {why, " no unmatched transfer;"};
      if (cov_unframed_claim_random == 0) why = {why, " no unframed claim in the random part;"};
      if (errors != 0) why = {why, $sformatf(" %0d mismatches;", errors)};
      $display(
          "tb_dfs_region_match: %0d cycles, %0d checks, %0d wraps, %0d unplaced drops, %0d transfers with no defined step",
          cycle, checks, cov_wrap, cov_drop, cov_skipped);
      $display("tb_dfs_region_match: %0d unframed claims, %0d in the random part",
               cov_unframed_claim, cov_unframed_claim_random);
      if (why == "") $display("TEST PASSED: tb_dfs_region_match checks=%0d", checks);
      else begin
        $display("TEST FAILED: tb_dfs_region_match%s", why);
        $fatal(1, "tb_dfs_region_match");
      end
    end
    $finish;
  end

endmodule
