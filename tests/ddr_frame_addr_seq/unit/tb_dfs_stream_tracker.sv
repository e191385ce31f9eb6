// Unit bench for dfs_stream_tracker: anchor, the verdict table, wrap and
// frame count (to saturation), restart, claim and drop priorities, the error
// flag with clear_sticky and the error address; one frame's walk and the
// unframed transfer (no class, position as an abandoned one) directed, then
// random claims on a small region against a model.
module tb_dfs_stream_tracker #(
    parameter int ADDR_W = 30,
    parameter int CNT_W  = 16
);
  localparam int MAX_SHOWN = 20;
  localparam int WATCHDOG_CYCLES = 300000;
  localparam int RANDOM_CYCLES = 40000;
  localparam int OUTPUTS = 9;
  localparam longint CNT_MAX = (longint'(1) << CNT_W) - 1;
  localparam longint SPACE = longint'(1) << ADDR_W;
  // Encodings from the specification, kept apart from the RTL header.
  localparam int REASON_NONE = 0;
  localparam int REASON_PRECHARGE = 1;
  localparam int REASON_UNFRAMED = 8;
  localparam int WANT_NONE = 0;
  localparam int WANT_JUMP = 8;
  localparam int WANT_LOST = 2;
  localparam int WANT_BURST = 1;

  logic              clk;
  logic              rst_n;
  logic              restart;
  logic              clear_sticky;
  logic              claim;
  logic              drop;
  logic [ADDR_W-1:0] match_addr;
  logic              match_outcome;
  logic              match_unframed;
  logic              match_burst_ok;
  logic [ADDR_W-1:0] match_next;
  logic              match_wrap;
  logic              match_at_base;
  wire               known;
  wire  [ADDR_W-1:0] expect_addr;
  wire  [ CNT_W-1:0] frames;
  wire               err_flag;
  wire  [ADDR_W-1:0] err_addr;
  wire               jump_evt;
  wire               short_evt;
  wire               lost_evt;
  wire               burst_evt;

  dfs_stream_tracker #(
      .ADDR_W(ADDR_W),
      .CNT_W (CNT_W)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .restart       (restart),
      .clear_sticky  (clear_sticky),
      .claim         (claim),
      .drop          (drop),
      .match_addr    (match_addr),
      .match_outcome (match_outcome),
      .match_unframed(match_unframed),
      .match_burst_ok(match_burst_ok),
      .match_next    (match_next),
      .match_wrap    (match_wrap),
      .match_at_base (match_at_base),
      .known         (known),
      .expect_addr   (expect_addr),
      .frames        (frames),
      .err_flag      (err_flag),
      .err_addr      (err_addr),
      .jump_evt      (jump_evt),
      .short_evt     (short_evt),
      .lost_evt      (lost_evt),
      .burst_evt     (burst_evt)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  int unsigned              seed;
  int                       checks = 0;
  int                       errors = 0;
  int                       cycle = 0;
  int                       evals               [OUTPUTS];
  // Model.
  bit                       m_attached;
  bit                       m_known;
  longint                   m_expect;
  longint                   m_frames;
  bit                       m_err;
  bit          [ADDR_W-1:0] m_err_addr;
  // The region the stimulus walks: base, end, burst beats.
  longint                   r_base;
  longint                   r_end;
  longint                   r_step;
  // Stimulus coverage, by name.
  int                       cov                 [string];
  // Directed expectation of the events {jump, short, lost, burst} of the next
  // step, from the verdict table; -1 when none is given.
  int                       want = -1;
  // The reason of the transfer on the inputs (the tracker sees only the
  // unframed flag that the tap derives from it), and unframed claims counted
  // in the random part.
  logic        [       3:0] cur_reason;
  bit                       in_random = 0;
  int                       unframed_random = 0;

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
    $display("TEST FAILED: tb_dfs_stream_tracker watchdog after %0d cycles", WATCHDOG_CYCLES);
    $fatal(1, "watchdog");
  end

  function automatic longint rnd(longint range);
    if (range <= 1) return 0;
    return longint'({$urandom, $urandom} % 64'(range));
  endfunction

  function automatic void hit(string name);
    if (cov.exists(name)) cov[name]++;
    else cov[name] = 1;
  endfunction

  task automatic step();
    bit complete = match_outcome == 1'b0;
    // Unframed is an abandoned transfer with reason UNFRAMED; abandoned with
    // any other reason is a hole.
    bit unframed = !complete && match_unframed;
    bit in_order = m_known && longint'(match_addr) == m_expect;
    bit jump, short_frame, lost, burst, any;
    #4;
    jump = claim && complete && m_known && !in_order && !match_at_base;
    short_frame = claim && complete && m_known && !in_order && match_at_base;
    lost = claim && !complete && !unframed;
    burst = claim && complete && !match_burst_ok;
    any = jump || short_frame || lost || burst;
    if (m_attached) begin
      `CHECK(0, "known", known, m_known)
      `CHECK(1, "expect_addr", expect_addr, ADDR_W'(m_expect))
      `CHECK(2, "frames", frames, CNT_W'(m_frames))
      `CHECK(3, "err_flag", err_flag, m_err)
      `CHECK(4, "err_addr", err_addr, m_err_addr)
      `CHECK(5, "jump_evt", jump_evt, jump)
      `CHECK(6, "short_evt", short_evt, short_frame)
      `CHECK(7, "lost_evt", lost_evt, lost)
      `CHECK(8, "burst_evt", burst_evt, burst)
    end
    if (want >= 0) begin
      bit [3:0] got = {jump_evt, short_evt, lost_evt, burst_evt};
      checks++;
      if (got !== 4'(want)) begin
        errors++;
        if (errors <= MAX_SHOWN)
          $display(
              "[%0d] MISMATCH events {jump,short,lost,burst}: got %b expected %b%s",
              cycle,
              got,
              4'(want),
              $sformatf(
                  " (outcome %0d reason %0d at 0x%0h)", match_outcome, cur_reason, match_addr
              )
          );
      end
      want = -1;
    end
    if (rst_n && m_attached) begin
      if (claim && complete && !m_known) hit("anchor");
      if (claim && complete && in_order) hit("in order");
      if (jump) hit("JUMP");
      if (short_frame) hit("SHORT_FRAME");
      if (lost && in_order) hit("LOST at the expected address");
      if (lost && m_known && !in_order) hit("LOST elsewhere");
      if (lost && !m_known) hit("LOST before an anchor");
      if (lost) hit($sformatf("LOST of reason %0d", cur_reason));
      if (claim && unframed && in_order) hit("unframed at the expected address");
      if (claim && unframed && m_known && !in_order) hit("unframed elsewhere");
      if (claim && unframed && !m_known) hit("unframed before an anchor");
      if (claim && unframed && in_order && match_wrap) hit("wrap by an unframed transfer");
      if (claim && complete && int'(cur_reason) == REASON_UNFRAMED)
        hit("complete of reason UNFRAMED");
      if (claim && unframed && in_random) unframed_random++;
      if (burst) hit("BURST");
      if (jump && burst) hit("JUMP with BURST");
      if (restart && claim) hit("restart with a claim");
      if (restart && drop) hit("restart with a drop");
      if (drop && !claim && !restart && m_known) hit("drop of a known position");
      if (clear_sticky && any) hit("clear with an event");
      if (clear_sticky && !any && m_err) hit("clear of a set flag");
      if (claim && match_wrap && (complete || in_order)) hit("wrap");
      if (lost && in_order && match_wrap) hit("wrap by an abandoned transfer");
      if (m_frames == CNT_MAX && claim && match_wrap && (complete || in_order))
        hit("wrap at saturation");
    end
    @(posedge clk);
    cycle++;
    if (!rst_n) begin
      m_attached = 1;
      m_known = 0;
      m_expect = 0;
      m_frames = 0;
      m_err = 0;
      m_err_addr = 0;
    end else begin
      if (restart) begin
        m_known  = 0;
        m_expect = 0;
        m_frames = 0;
      end else if (claim) begin
        if (complete || in_order) begin
          m_known  = 1;
          m_expect = longint'(match_next);
          if (match_wrap && m_frames < CNT_MAX) m_frames++;
        end
      end else if (drop) begin
        m_known  = 0;
        m_expect = 0;
      end
      m_err = (clear_sticky ? 0 : m_err) || any;
      if (any) m_err_addr = match_addr;
    end
    #1;
  endtask

  // Puts a transfer at addr on the inputs, with next, wrap and at-base as
  // the region match computes them for the stimulus's region, and the
  // unframed flag as the tap derives it from the outcome and the reason
  // (by default NONE when complete, PRECHARGE when abandoned).
  task automatic put(longint addr, bit outcome, bit burst_ok, longint beats, int reason = -1);
    longint next = addr + beats;
    claim = 1;
    match_addr = ADDR_W'(addr);
    match_outcome = outcome;
    cur_reason = 4'((reason >= 0) ? reason : outcome ? REASON_PRECHARGE : REASON_NONE);
    match_unframed = outcome && (int'(cur_reason) == REASON_UNFRAMED);
    match_burst_ok = burst_ok;
    match_wrap = next >= r_end;
    match_next = match_wrap ? ADDR_W'(r_base) : ADDR_W'(next);
    match_at_base = addr == r_base;
  endtask

  task automatic quiet();
    claim = 0;
    drop = 0;
    restart = 0;
    clear_sticky = 0;
  endtask

  // The position after a step, against values worked out from the verdict table.
  task automatic expect_position(bit exp_known, longint exp_expect, longint exp_frames,
                                 string what);
    checks++;
    if (known !== exp_known || expect_addr !== ADDR_W'(exp_expect)
        || frames !== CNT_W'(exp_frames)) begin
      errors++;
      if (errors <= MAX_SHOWN)
        $display(
            "[%0d] MISMATCH %s: position %0d 0x%0h frames %0d, expected %0d 0x%0h frames %0d",
            cycle,
            what,
            known,
            expect_addr,
            frames,
            exp_known,
            exp_expect,
            exp_frames
        );
    end
  endtask

  // The next expected address of a transfer at addr in the stimulus's region.
  function automatic longint next_of(longint addr);
    return (addr + r_step >= r_end) ? r_base : addr + r_step;
  endfunction

  task automatic new_region(longint bursts, longint beats);
    r_step = beats;
    r_base = rnd(SPACE - bursts * beats);
    r_end  = r_base + bursts * beats;
  endtask

  initial begin
    longint              walk            [7];
    bit                  abandon         [7];
    longint              pos;
    longint              wraps;
    logic   [ADDR_W-1:0] err_addr_before;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    foreach (evals[i]) evals[i] = 0;
    m_attached = 0;
    rst_n = 0;
    quiet();
    new_region(4, 8);
    put(r_base, 0, 1, 8);
    #1;
    repeat (3) step();
    rst_n = 1;
    quiet();
    step();
    // The specification's walk of one frame: 32 beats, 8-beat bursts.
    r_base = 'h100;
    r_end = 'h120;
    r_step = 8;
    walk = '{'h110, 'h118, 'h100, 'h110, 'h118, 'h108, 'h100};
    abandon = '{0, 0, 0, 0, 1, 0, 0};
    foreach (walk[i]) begin
      put(walk[i], abandon[i], 1, 8);
      step();
    end
    quiet();
    step();
    `CHECK(2, "frames after the walk", frames, CNT_W'(2))
    `CHECK(1, "position after the walk", expect_addr, ADDR_W'('h108))
    // Restart wins over a claim and over a drop. A claim and a drop never
    // come together: one needs a placed transfer, the other an unplaced one.
    put('h108, 0, 1, 8);
    restart = 1;
    step();
    restart = 0;
    put('h108, 0, 0, 8);
    step();
    quiet();
    drop = 1;
    restart = 1;
    step();
    quiet();
    put('h100, 0, 1, 8);
    step();
    quiet();
    drop = 1;
    step();
    quiet();
    // Unframed transfers (abandoned, reason UNFRAMED): no class, the position
    // moved as an abandoned transfer moves it. A restart and a clear first, so
    // the error flag shows that nothing sets it.
    restart = 1;
    clear_sticky = 1;
    step();
    quiet();
    r_base = 'h200;
    r_end = 'h220;
    r_step = 8;
    err_addr_before = err_addr;
    // Position unknown: unchanged, nothing raised.
    put('h208, 1, 1, 8, REASON_UNFRAMED);
    want = WANT_NONE;
    step();
    expect_position(0, 0, 0, "unframed before an anchor");
    put('h200, 0, 1, 8);
    want = WANT_NONE;
    step();
    expect_position(1, 'h208, 0, "anchor");
    // Elsewhere (and at the base, which is no SHORT_FRAME): unchanged.
    put('h210, 1, 1, 8, REASON_UNFRAMED);
    want = WANT_NONE;
    step();
    expect_position(1, 'h208, 0, "unframed elsewhere");
    put('h200, 1, 1, 8, REASON_UNFRAMED);
    want = WANT_NONE;
    step();
    expect_position(1, 'h208, 0, "unframed at the base, elsewhere");
    // At the expected address: advances, with a wrong burst too (never BURST),
    // wraps to the base and counts the frame; then a whole frame of them,
    // back to back.
    put('h208, 1, 0, 8, REASON_UNFRAMED);
    want = WANT_NONE;
    step();
    expect_position(1, 'h210, 0, "unframed at the expected address");
    put('h210, 1, 1, 8, REASON_UNFRAMED);
    want = WANT_NONE;
    step();
    put('h218, 1, 1, 8, REASON_UNFRAMED);
    want = WANT_NONE;
    step();
    expect_position(1, 'h200, 1, "wrap by an unframed transfer");
    for (longint a = 'h200; a < 'h220; a += 8) begin
      put(a, 1, 1, 8, REASON_UNFRAMED);
      want = WANT_NONE;
      step();
    end
    expect_position(1, 'h200, 2, "a frame of unframed transfers");
    quiet();
    step();
    checks++;
    if (err_flag !== 1'b0 || err_addr !== err_addr_before) begin
      errors++;
      $display("[%0d] MISMATCH unframed transfers set the error flag %0d or address 0x%0h", cycle,
               err_flag, err_addr);
    end
    // Every other reason, 0 to 7 and 9 to 15, is a hole: LOST at the expected
    // address (advancing) and elsewhere (unchanged).
    pos   = 'h200;
    wraps = 2;
    for (int reason = 0; reason < 16; reason++) begin
      if (reason == REASON_UNFRAMED) continue;
      put(pos, 1, 1, 8, reason);
      want = WANT_LOST;
      step();
      if (next_of(pos) == r_base) wraps++;
      pos = next_of(pos);
      expect_position(1, pos, wraps, $sformatf("LOST of reason %0d in order", reason));
      put(next_of(pos), 1, 1, 8, reason);
      want = WANT_LOST;
      step();
      expect_position(1, pos, wraps, $sformatf("LOST of reason %0d elsewhere", reason));
    end
    // UNFRAMED on a complete transfer is no unframed transfer: in order,
    // JUMP and BURST as any complete one.
    put(pos, 0, 1, 8, REASON_UNFRAMED);
    want = WANT_NONE;
    step();
    if (next_of(pos) == r_base) wraps++;
    pos = next_of(pos);
    expect_position(1, pos, wraps, "complete of reason UNFRAMED in order");
    // Elsewhere and not at the base, with a wrong burst.
    pos = next_of(pos);
    if (pos == r_base) pos = next_of(pos);
    put(pos, 0, 0, 8, REASON_UNFRAMED);
    want = WANT_JUMP | WANT_BURST;
    step();
    quiet();
    // Frame count to saturation: one-burst region, every transfer wraps.
    r_base = 'h40;
    r_end  = 'h48;
    for (longint i = 0; i < CNT_MAX + 4 && i < 70000; i++) begin
      put('h40, 0, 1, 8);
      step();
    end
    quiet();
    step();
    // Random.
    in_random = 1;
    new_region(2 + rnd(6), longint'(1) << (1 + rnd(4)));
    for (int i = 0; i < RANDOM_CYCLES; i++) begin
      longint a;
      longint beats;
      int     reason;
      beats = r_step;
      if ($urandom_range(0, 199) == 0) new_region(2 + rnd(6), longint'(1) << (1 + rnd(4)));
      case (rnd(
          10
      ))
        0: a = r_base;
        1: a = r_base + rnd((r_end - r_base) / r_step) * r_step;
        2: a = rnd(SPACE);
        default: a = known ? longint'(expect_addr) : r_base + rnd(r_end - r_base);
      endcase
      if (rnd(8) == 0) beats = longint'(1) << (1 + rnd(4));
      // Every reason, UNFRAMED more often than its share.
      reason = (rnd(3) == 0) ? REASON_UNFRAMED : int'(rnd(16));
      put(a, rnd(6) == 0, rnd(8) != 0, beats, reason);
      claim = rnd(4) != 0;
      if (rnd(10) == 0) match_wrap = !match_wrap;
      drop = !claim && rnd(8) == 0;
      restart = rnd(60) == 0;
      clear_sticky = rnd(30) == 0;
      rst_n = rnd(2000) != 0;
      step();
    end
    in_random = 0;
    rst_n = 1;
    quiet();
    step();
    step();
    begin
      static string why = "";
      static
      string
      need[] = '{
          "anchor",
          "in order",
          "JUMP",
          "SHORT_FRAME",
          "LOST at the expected address",
          "LOST elsewhere",
          "LOST before an anchor",
          "BURST",
          "JUMP with BURST",
          "restart with a claim",
          "restart with a drop",
          "drop of a known position",
          "clear with an event",
          "clear of a set flag",
          "wrap",
          "wrap by an abandoned transfer",
          "unframed at the expected address",
          "unframed elsewhere",
          "unframed before an anchor",
          "wrap by an unframed transfer",
          "complete of reason UNFRAMED"
      };
      foreach (evals[i]) if (evals[i] == 0) why = {why, $sformatf(" output %0d never checked;", i)};
      foreach (need[i]) if (!cov.exists(need[i])) why = {why, " not covered: ", need[i], ";"};
      for (int reason = 0; reason < 16; reason++)
      if (reason != REASON_UNFRAMED && !cov.exists($sformatf("LOST of reason %0d", reason)))
        why = {why, $sformatf(" no LOST of reason %0d;", reason)};
      if (unframed_random == 0) why = {why, " no unframed claim in the random part;"};
      if (CNT_MAX < 70000 && !cov.exists("wrap at saturation")) why = {why, " no saturation;"};
      if (errors != 0) why = {why, $sformatf(" %0d mismatches;", errors)};
      foreach (cov[name]) $display("  cover %-32s %0d", name, cov[name]);
      $display(
          "tb_dfs_stream_tracker: %0d cycles, %0d checks, %0d unframed claims in the random part",
          cycle, checks, unframed_random);
      if (why == "") $display("TEST PASSED: tb_dfs_stream_tracker checks=%0d", checks);
      else begin
        $display("TEST FAILED: tb_dfs_stream_tracker%s", why);
        $fatal(1, "tb_dfs_stream_tracker");
      end
    end
    $finish;
  end
endmodule
