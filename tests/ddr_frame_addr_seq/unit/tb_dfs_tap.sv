// Unit bench for dfs_tap: the T registers load every edge (valid only on a
// transfer, fields whatever the handshake), reset empties them, and the
// linear address, placed, burst-known and unframed flags follow the map, the
// flags and the outcome with its reason; directed cases, then random held
// offers against a small model.
module tb_dfs_tap #(
    parameter int BA_W  = 4,
    parameter int ROW_W = 16,
    parameter int COL_W = 10,
    parameter int TS_W  = 16
);
  localparam int ADDR_W = ROW_W + BA_W + COL_W;
  localparam int MAX_SHOWN = 20;
  localparam int WATCHDOG_CYCLES = 100000;
  localparam int RANDOM_CYCLES = 20000;
  localparam int OUTPUTS = 10;

  // Encodings from the specification, kept apart from the RTL header.
  localparam logic [1:0] RES_KNOWN = 2'd1;
  localparam logic [1:0] RES_CONFIG = 2'd2;
  localparam logic [3:0] REASON_UNFRAMED = 4'd8;

  logic              clk;
  logic              rst_n;
  logic              s_txn_valid;
  logic              s_txn_ready;
  logic              s_txn_outcome;
  logic [       3:0] s_txn_reason;
  logic              s_txn_dir;
  logic [  BA_W-1:0] s_txn_bank;
  logic [ ROW_W-1:0] s_txn_row;
  logic [       1:0] s_txn_row_flag;
  logic [ COL_W-1:0] s_txn_col;
  logic [       2:0] s_txn_burst_len;
  logic [       1:0] s_txn_burst_flag;
  logic [  TS_W-1:0] s_txn_issue_ts;
  logic [  TS_W-1:0] s_txn_end_ts;
  logic              cfg_map;
  wire               tap_valid;
  wire               tap_outcome;
  wire               tap_unframed;
  wire               tap_dir;
  wire  [ADDR_W-1:0] tap_addr;
  wire               tap_placed;
  wire               tap_burst_known;
  wire  [       2:0] tap_burst_len;
  wire  [  TS_W-1:0] tap_issue_ts;
  wire  [  TS_W-1:0] tap_end_ts;

  dfs_tap #(
      .BA_W  (BA_W),
      .ROW_W (ROW_W),
      .COL_W (COL_W),
      .TS_W  (TS_W),
      .ADDR_W(ADDR_W)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_txn_valid     (s_txn_valid),
      .s_txn_ready     (s_txn_ready),
      .s_txn_outcome   (s_txn_outcome),
      .s_txn_reason    (s_txn_reason),
      .s_txn_dir       (s_txn_dir),
      .s_txn_bank      (s_txn_bank),
      .s_txn_row       (s_txn_row),
      .s_txn_row_flag  (s_txn_row_flag),
      .s_txn_col       (s_txn_col),
      .s_txn_burst_len (s_txn_burst_len),
      .s_txn_burst_flag(s_txn_burst_flag),
      .s_txn_issue_ts  (s_txn_issue_ts),
      .s_txn_end_ts    (s_txn_end_ts),
      .cfg_map         (cfg_map),
      .tap_valid       (tap_valid),
      .tap_outcome     (tap_outcome),
      .tap_unframed    (tap_unframed),
      .tap_dir         (tap_dir),
      .tap_addr        (tap_addr),
      .tap_placed      (tap_placed),
      .tap_burst_known (tap_burst_known),
      .tap_burst_len   (tap_burst_len),
      .tap_issue_ts    (tap_issue_ts),
      .tap_end_ts      (tap_end_ts)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  int unsigned            seed;
  int                     checks = 0;
  int                     errors = 0;
  int                     cycle = 0;
  int                     evals                   [OUTPUTS];
  // Model: the T registers as the specification states them.
  bit                     m_valid;
  bit                     m_outcome;
  bit          [     3:0] m_reason;
  bit                     m_dir;
  longint                 m_bank;
  longint                 m_row;
  bit          [     1:0] m_row_flag;
  longint                 m_col;
  bit          [     2:0] m_code;
  bit          [     1:0] m_bflag;
  bit          [TS_W-1:0] m_issue;
  bit          [TS_W-1:0] m_end;
  bit                     m_attached;
  // Stimulus coverage: every burst code with every burst flag, both maps
  // with the last column, a held offer, reset in operation.
  int                     cov_code_flag           [      8] [ 4];
  int                     cov_map_last_col        [      2];
  int                     cov_held = 0;
  int                     cov_reset = 0;
  // Every reason with both outcomes as a transfer; unframed transfers taken in
  // the random part.
  int                     cov_reason              [      2] [16];
  int                     cov_unframed_random = 0;
  bit                     in_random = 0;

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
    $display("TEST FAILED: tb_dfs_tap watchdog after %0d cycles", WATCHDOG_CYCLES);
    $fatal(1, "watchdog");
  end

  // The linear address by arithmetic on the fields: one column is one beat.
  function automatic longint linear(bit map, longint bank, longint row, longint col);
    longint cols = longint'(1) << COL_W;
    longint rows = longint'(1) << ROW_W;
    longint banks = longint'(1) << BA_W;
    if (map == 1'b0) return (row * banks + bank) * cols + col;
    return (bank * rows + row) * cols + col;
  endfunction

  // Mid-cycle: every output against the model; then the edge.
  task automatic step();
    #4;
    if (m_attached) begin
      `CHECK(0, "tap_valid", tap_valid, m_valid)
      `CHECK(1, "tap_outcome", tap_outcome, m_outcome)
      `CHECK(2, "tap_dir", tap_dir, m_dir)
      `CHECK(3, "tap_addr", tap_addr, ADDR_W'(linear(cfg_map, m_bank, m_row, m_col)))
      `CHECK(4, "tap_placed", tap_placed, m_row_flag == RES_KNOWN)
      `CHECK(5, "tap_burst_known", tap_burst_known,
             (m_bflag == RES_KNOWN || m_bflag == RES_CONFIG) && m_code >= 1 && m_code <= 4)
      `CHECK(6, "tap_burst_len", tap_burst_len, m_code)
      `CHECK(7, "tap_issue_ts", tap_issue_ts, m_issue)
      `CHECK(8, "tap_end_ts", tap_end_ts, m_end)
      // Unframed: abandoned with reason UNFRAMED; the reason of a complete
      // transfer is no flag.
      `CHECK(9, "tap_unframed", tap_unframed, m_outcome && (m_reason == REASON_UNFRAMED))
      if (m_valid && m_outcome && m_reason == REASON_UNFRAMED && in_random) cov_unframed_random++;
    end
    if (s_txn_valid && !s_txn_ready && rst_n) cov_held++;
    @(posedge clk);
    cycle++;
    if (!rst_n) begin
      m_attached = 1;
      m_valid = 0;
      m_outcome = 0;
      m_reason = 0;
      m_dir = 0;
      m_bank = 0;
      m_row = 0;
      m_row_flag = 0;
      m_col = 0;
      m_code = 0;
      m_bflag = 0;
      m_issue = 0;
      m_end = 0;
    end else begin
      m_valid = s_txn_valid && s_txn_ready;
      m_outcome = s_txn_outcome;
      m_reason = s_txn_reason;
      m_dir = s_txn_dir;
      m_bank = longint'(s_txn_bank);
      m_row = longint'(s_txn_row);
      m_row_flag = s_txn_row_flag;
      m_col = longint'(s_txn_col);
      m_code = s_txn_burst_len;
      m_bflag = s_txn_burst_flag;
      m_issue = s_txn_issue_ts;
      m_end = s_txn_end_ts;
      cov_code_flag[s_txn_burst_len][s_txn_burst_flag]++;
      if (s_txn_col == {COL_W{1'b1}}) cov_map_last_col[cfg_map]++;
      if (s_txn_valid && s_txn_ready) cov_reason[s_txn_outcome][s_txn_reason]++;
    end
    #1;
  endtask

  task automatic random_fields();
    s_txn_outcome = 1'($urandom);
    // UNFRAMED more often than its share, so unframed transfers are many.
    s_txn_reason = ($urandom_range(0, 3) == 0) ? REASON_UNFRAMED : 4'($urandom);
    s_txn_dir = 1'($urandom);
    s_txn_bank = BA_W'($urandom);
    s_txn_row = ROW_W'($urandom);
    s_txn_row_flag = 2'($urandom);
    s_txn_col = ($urandom_range(0, 7) == 0) ? {COL_W{1'b1}} : COL_W'($urandom);
    s_txn_burst_len = 3'($urandom);
    s_txn_burst_flag = 2'($urandom);
    s_txn_issue_ts = TS_W'($urandom);
    s_txn_end_ts = TS_W'($urandom);
  endtask

  initial begin
    bit held;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    foreach (evals[i]) evals[i] = 0;
    foreach (cov_code_flag[c, f]) cov_code_flag[c][f] = 0;
    foreach (cov_reason[o, r]) cov_reason[o][r] = 0;
    cov_map_last_col = '{0, 0};
    m_attached = 0;
    rst_n = 0;
    s_txn_valid = 0;
    s_txn_ready = 0;
    cfg_map = 0;
    random_fields();
    #1;
    repeat (3) step();
    rst_n = 1;
    // Directed: every code with every flag, as transfers, both maps, fields
    // at their extremes.
    for (int map = 0; map < 2; map++)
    for (int code = 0; code < 8; code++)
    for (int flag = 0; flag < 4; flag++) begin
      random_fields();
      cfg_map = 1'(map);
      s_txn_valid = 1;
      s_txn_ready = 1;
      s_txn_burst_len = 3'(code);
      s_txn_burst_flag = 2'(flag);
      s_txn_row_flag = 2'(flag);
      s_txn_col = (code % 2 == 0) ? {COL_W{1'b1}} : '0;
      s_txn_bank = (flag % 2 == 0) ? {BA_W{1'b1}} : '0;
      s_txn_row = (code < 4) ? {ROW_W{1'b1}} : ROW_W'(1);
      step();
    end
    // Every reason with both outcomes, as transfers: only abandoned with
    // UNFRAMED is unframed; UNFRAMED on a complete transfer is not, nor is an
    // abandon of any other reason. Then the flag after a transfer that is
    // not one, and after a held offer that is.
    for (int outcome = 0; outcome < 2; outcome++)
    for (int reason = 0; reason < 16; reason++) begin
      random_fields();
      s_txn_valid   = 1;
      s_txn_ready   = 1;
      s_txn_outcome = 1'(outcome);
      s_txn_reason  = 4'(reason);
      step();
    end
    s_txn_outcome = 1;
    s_txn_reason  = REASON_UNFRAMED;
    step();
    s_txn_outcome = 0;
    step();
    s_txn_outcome = 1;
    s_txn_ready   = 0;
    step();
    s_txn_ready = 1;
    step();
    // The map is read combinationally on the registered fields.
    random_fields();
    s_txn_valid = 1;
    s_txn_ready = 1;
    step();
    s_txn_valid = 0;
    cfg_map = 0;
    step();
    cfg_map = 1;
    step();
    // Fields load whatever the handshake.
    s_txn_valid = 0;
    s_txn_ready = 1;
    random_fields();
    step();
    s_txn_valid = 1;
    s_txn_ready = 0;
    step();
    s_txn_ready = 1;
    step();
    s_txn_valid = 0;
    // Random: offers held until taken, reset now and then.
    held = 0;
    in_random = 1;
    for (int i = 0; i < RANDOM_CYCLES; i++) begin
      if (!held) begin
        s_txn_valid = 1'($urandom);
        random_fields();
      end
      s_txn_ready = 1'($urandom);
      if ($urandom_range(0, 15) == 0) cfg_map = 1'($urandom);
      if (!held && $urandom_range(0, 499) == 0) begin
        rst_n = 0;
        cov_reset++;
      end else rst_n = 1;
      held = s_txn_valid && !s_txn_ready && rst_n;
      step();
    end
    // A held offer is taken before the end.
    in_random = 0;
    rst_n = 1;
    s_txn_ready = 1;
    step();
    s_txn_valid = 0;
    step();
    begin
      static string why = "";
      foreach (evals[i]) if (evals[i] == 0) why = {why, $sformatf(" output %0d never checked;", i)};
      foreach (cov_code_flag[c, f])
      if (cov_code_flag[c][f] == 0) why = {why, $sformatf(" code %0d flag %0d not driven;", c, f)};
      if (cov_map_last_col[0] == 0 || cov_map_last_col[1] == 0)
        why = {why, " last column not driven in both maps;"};
      foreach (cov_reason[o, r])
      if (cov_reason[o][r] == 0) why = {why, $sformatf(" outcome %0d reason %0d not taken;", o, r)};
      if (cov_unframed_random == 0) why = {why, " no unframed transfer in the random part;"};
      if (cov_held == 0) why = {why, " no held offer;"};
      if (cov_reset == 0) why = {why, " no reset in operation;"};
      if (errors != 0) why = {why, $sformatf(" %0d mismatches;", errors)};
      $display("tb_dfs_tap: %0d cycles, %0d checks, %0d held offer cycles, %0d resets", cycle,
               checks, cov_held, cov_reset);
      $display("tb_dfs_tap: %0d unframed transfers in the random part", cov_unframed_random);
      if (why == "") $display("TEST PASSED: tb_dfs_tap checks=%0d", checks);
      else begin
        $display("TEST FAILED: tb_dfs_tap%s", why);
        $fatal(1, "tb_dfs_tap");
      end
    end
    $finish;
  end
endmodule
