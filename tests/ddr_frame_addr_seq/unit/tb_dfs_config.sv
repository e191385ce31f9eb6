// Unit bench for dfs_config: registers taken only on cfg_apply, the check
// cycle after it (C1 to C5 per enabled stream), active, refused and applied
// flags at the check edge, the CONFIG event with its lowest stream and base;
// directed cases, then random configurations and applies against a model.
module tb_dfs_config #(
    parameter int STREAMS = 4,
    parameter int ADDR_W  = 30
);
  localparam int END_W = ADDR_W + 1;
  localparam int MAX_SHOWN = 20;
  localparam int WATCHDOG_CYCLES = 100000;
  localparam int RANDOM_CYCLES = 20000;
  localparam int OUTPUTS = 13;
  localparam longint SPACE = longint'(1) << ADDR_W;

  logic                      clk;
  logic                      rst_n;
  logic                      cfg_apply;
  logic                      cfg_map;
  logic [       STREAMS-1:0] cfg_enable;
  logic [       STREAMS-1:0] cfg_dir;
  logic [STREAMS*ADDR_W-1:0] cfg_base;
  logic [STREAMS*ADDR_W-1:0] cfg_frame_len;
  logic [     STREAMS*3-1:0] cfg_burst_len;
  wire                       map;
  wire  [       STREAMS-1:0] stream_enable;
  wire  [       STREAMS-1:0] stream_dir;
  wire  [STREAMS*ADDR_W-1:0] stream_base_flat;
  wire  [ STREAMS*END_W-1:0] stream_end_flat;
  wire  [     STREAMS*3-1:0] stream_burst_flat;
  wire                       check_now;
  wire  [       STREAMS-1:0] active;
  wire  [       STREAMS-1:0] cfg_err;
  wire                       applied;
  wire                       config_evt;
  wire  [               2:0] config_stream;
  wire  [        ADDR_W-1:0] config_base;

  dfs_config #(
      .STREAMS(STREAMS),
      .ADDR_W (ADDR_W)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_apply        (cfg_apply),
      .cfg_map          (cfg_map),
      .cfg_enable       (cfg_enable),
      .cfg_dir          (cfg_dir),
      .cfg_base         (cfg_base),
      .cfg_frame_len    (cfg_frame_len),
      .cfg_burst_len    (cfg_burst_len),
      .map              (map),
      .stream_enable    (stream_enable),
      .stream_dir       (stream_dir),
      .stream_base_flat (stream_base_flat),
      .stream_end_flat  (stream_end_flat),
      .stream_burst_flat(stream_burst_flat),
      .check_now        (check_now),
      .active           (active),
      .cfg_err          (cfg_err),
      .applied          (applied),
      .config_evt       (config_evt),
      .config_stream    (config_stream),
      .config_base      (config_base)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  int unsigned seed;
  int          checks = 0;
  int          errors = 0;
  int          cycle = 0;
  int          evals                [OUTPUTS];
  // Model registers.
  bit          m_attached;
  bit          m_map;
  bit          m_enable             [STREAMS];
  bit          m_dir                [STREAMS];
  longint      m_base               [STREAMS];
  longint      m_len                [STREAMS];
  int          m_code               [STREAMS];
  bit          m_check;
  bit          m_active             [STREAMS];
  bit          m_cfg_err            [STREAMS];
  bit          m_applied;
  // Stimulus coverage: each check failing, a check that passes every
  // stream, events naming each stream, consecutive applies, reset.
  int          cov_check            [      5];
  int          cov_pass = 0;
  int          cov_evt_stream       [STREAMS];
  int          cov_back_to_back = 0;
  int          cov_reset = 0;
  bit          prev_apply;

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
    $display("TEST FAILED: tb_dfs_config watchdog after %0d cycles", WATCHDOG_CYCLES);
    $fatal(1, "watchdog");
  end

  function automatic bit code_ok(int code);
    return code >= 1 && code <= 4;
  endfunction

  // Which of C1..C5 stream s fails on the model's registers.
  function automatic bit fails(int s, ref bit which[5]);
    bit c[5];
    if (!m_enable[s]) return 0;
    c[0] = !code_ok(m_code[s]);
    c[1] = m_len[s] == 0;
    c[2] = code_ok(m_code[s]) && (m_len[s] % (longint'(1) << m_code[s])) != 0;
    c[3] = m_base[s] + m_len[s] > SPACE;
    c[4] = 0;
    for (int t = 0; t < STREAMS; t++)
    if (t != s && m_enable[t] && m_len[s] != 0 && m_len[t] != 0 &&
        m_base[s] < m_base[t] + m_len[t] && m_base[t] < m_base[s] + m_len[s])
      c[4] = 1;
    foreach (c[k]) which[k] |= c[k];
    return c[0] || c[1] || c[2] || c[3] || c[4];
  endfunction

  task automatic step();
    bit which   [      5];
    bit f       [STREAMS];
    int lowest;
    bit any_bad;
    #4;
    foreach (which[k]) which[k] = 0;
    lowest = -1;
    for (int s = STREAMS - 1; s >= 0; s--) begin
      f[s] = fails(s, which);
      if (f[s]) lowest = s;
    end
    any_bad = lowest >= 0;
    if (m_attached) begin
      `CHECK(0, "map", map, m_map)
      for (int s = 0; s < STREAMS; s++) begin
        `CHECK(1, $sformatf("stream_enable[%0d]", s), stream_enable[s], m_enable[s])
        `CHECK(2, $sformatf("stream_dir[%0d]", s), stream_dir[s], m_dir[s])
        `CHECK(3, $sformatf("stream_base[%0d]", s), stream_base_flat[s*ADDR_W+:ADDR_W],
               ADDR_W'(m_base[s]))
        `CHECK(4, $sformatf("stream_end[%0d]", s), stream_end_flat[s*END_W+:END_W],
               END_W'(m_base[s] + m_len[s]))
        `CHECK(5, $sformatf("stream_burst[%0d]", s), stream_burst_flat[s*3+:3], 3'(m_code[s]))
        `CHECK(6, $sformatf("active[%0d]", s), active[s], m_active[s])
        `CHECK(7, $sformatf("cfg_err[%0d]", s), cfg_err[s], m_cfg_err[s])
      end
      `CHECK(8, "check_now", check_now, m_check)
      `CHECK(9, "applied", applied, m_applied)
      `CHECK(10, "config_evt", config_evt, m_check && any_bad)
      `CHECK(11, "config_stream", config_stream, (m_check && any_bad) ? 3'(lowest) : 3'd0)
      `CHECK(12, "config_base", config_base,
             (m_check && any_bad) ? ADDR_W'(m_base[lowest]) : ADDR_W'(0))
      if (m_check) begin
        foreach (which[k]) if (which[k]) cov_check[k]++;
        if (!any_bad) cov_pass++;
        else cov_evt_stream[lowest]++;
      end
    end
    if (cfg_apply && prev_apply && rst_n) cov_back_to_back++;
    prev_apply = cfg_apply && rst_n;
    @(posedge clk);
    cycle++;
    if (!rst_n) begin
      m_attached = 1;
      m_map = 0;
      m_check = 0;
      m_applied = 0;
      for (int s = 0; s < STREAMS; s++) begin
        m_enable[s] = 0;
        m_dir[s] = 0;
        m_base[s] = 0;
        m_len[s] = 0;
        m_code[s] = 0;
        m_active[s] = 0;
        m_cfg_err[s] = 0;
      end
    end else begin
      if (m_check) begin
        for (int s = 0; s < STREAMS; s++) begin
          m_active[s]  = m_enable[s] && !f[s];
          m_cfg_err[s] = m_enable[s] && f[s];
        end
        m_applied = 1;
      end
      m_check = cfg_apply;
      if (cfg_apply) begin
        m_map = cfg_map;
        for (int s = 0; s < STREAMS; s++) begin
          m_enable[s] = cfg_enable[s];
          m_dir[s] = cfg_dir[s];
          m_base[s] = longint'(cfg_base[s*ADDR_W+:ADDR_W]);
          m_len[s] = longint'(cfg_frame_len[s*ADDR_W+:ADDR_W]);
          m_code[s] = int'(cfg_burst_len[s*3+:3]);
        end
      end
    end
    #1;
  endtask

  function automatic longint rnd(longint range);
    if (range <= 1) return 0;
    return longint'({$urandom, $urandom} % 64'(range));
  endfunction

  // A legal stream s: code 1..4, a few bursts, a base in its own slice.
  task automatic set_legal(int s);
    int     code = 1 + int'(rnd(4));
    longint slice = SPACE / longint'(STREAMS);
    longint len = (1 + rnd(4)) << code;
    cfg_enable[s] = 1;
    cfg_dir[s] = 1'($urandom);
    cfg_burst_len[s*3+:3] = 3'(code);
    cfg_frame_len[s*ADDR_W+:ADDR_W] = ADDR_W'(len);
    cfg_base[s*ADDR_W+:ADDR_W] = ADDR_W'(longint'(s) * slice + rnd(slice - len));
  endtask

  task automatic all_legal();
    for (int s = 0; s < STREAMS; s++) set_legal(s);
    cfg_map = 1'($urandom);
  endtask

  task automatic apply_and_check();
    cfg_apply = 1;
    step();
    cfg_apply = 0;
    step();
    step();
  endtask

  // A random configuration, each stream legal or broken in one way.
  task automatic random_cfg();
    all_legal();
    for (int s = 0; s < STREAMS; s++) begin
      int t = int'(rnd(longint'(STREAMS)));
      case (rnd(
          14
      ))
        0: cfg_burst_len[s*3+:3] = ($urandom_range(0, 1) == 0) ? 3'd0 : 3'(5 + rnd(3));
        1: cfg_frame_len[s*ADDR_W+:ADDR_W] = '0;
        2: cfg_frame_len[s*ADDR_W+:ADDR_W] = cfg_frame_len[s*ADDR_W+:ADDR_W] + 1'b1;
        3:
        cfg_base[s*ADDR_W+:ADDR_W] =
            ADDR_W'(SPACE - rnd(longint'(cfg_frame_len[s*ADDR_W+:ADDR_W])));
        4, 5:
        cfg_base[s*ADDR_W+:ADDR_W] = cfg_base[t*ADDR_W+:ADDR_W] + ADDR_W'(rnd(6)) - ADDR_W'(3);
        6: cfg_enable[s] = 0;
        7: begin
          cfg_base[s*ADDR_W+:ADDR_W] = ADDR_W'(rnd(SPACE));
          cfg_frame_len[s*ADDR_W+:ADDR_W] = ADDR_W'(rnd(SPACE));
          cfg_burst_len[s*3+:3] = 3'($urandom);
        end
        default: ;
      endcase
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    foreach (evals[i]) evals[i] = 0;
    foreach (cov_check[k]) cov_check[k] = 0;
    foreach (cov_evt_stream[s]) cov_evt_stream[s] = 0;
    prev_apply = 0;
    m_attached = 0;
    rst_n = 0;
    cfg_apply = 0;
    random_cfg();
    #1;
    repeat (3) step();
    rst_n = 1;
    // Nothing before an apply, whatever the pins.
    repeat (3) begin
      random_cfg();
      step();
    end
    // Legal, then each check alone on each stream.
    all_legal();
    apply_and_check();
    for (int s = 0; s < STREAMS; s++) begin
      int code;
      int t;
      all_legal();
      cfg_burst_len[s*3+:3] = 3'd0;  // C1
      apply_and_check();
      all_legal();
      cfg_burst_len[s*3+:3] = 3'd7;  // C1
      apply_and_check();
      all_legal();
      cfg_frame_len[s*ADDR_W+:ADDR_W] = '0;  // C2
      apply_and_check();
      all_legal();
      code = int'(cfg_burst_len[s*3+:3]);
      cfg_frame_len[s*ADDR_W+:ADDR_W] = ADDR_W'((longint'(3) << code) + (longint'(1) << (code - 1)));
      apply_and_check();  // C3
      all_legal();
      cfg_base[s*ADDR_W+:ADDR_W] = ADDR_W'(SPACE - 2);  // C4
      apply_and_check();
      all_legal();
      cfg_base[s*ADDR_W+:ADDR_W] = ADDR_W'(SPACE - longint'(cfg_frame_len[s*ADDR_W+:ADDR_W]));
      apply_and_check();  // ends exactly at the top: legal
      if (STREAMS > 1) begin
        t = (s + 1) % STREAMS;
        all_legal();
        cfg_base[s*ADDR_W+:ADDR_W] = cfg_base[t*ADDR_W+:ADDR_W] + 1'b1;  // C5
        cfg_dir[s] = !cfg_dir[t];
        apply_and_check();
        all_legal();  // touching: legal
        cfg_base[s*ADDR_W+:ADDR_W] = cfg_base[t*ADDR_W+:ADDR_W] + cfg_frame_len[t*ADDR_W+:ADDR_W];
        cfg_base[s*ADDR_W+:ADDR_W] = (longint'(cfg_base[s*ADDR_W+:ADDR_W]) +
                                      longint'(cfg_frame_len[s*ADDR_W+:ADDR_W]) > SPACE) ?
            ADDR_W'(0) : cfg_base[s*ADDR_W+:ADDR_W];
        apply_and_check();
        all_legal();  // an empty region inside another overlaps nothing
        cfg_frame_len[s*ADDR_W+:ADDR_W] = '0;
        cfg_base[s*ADDR_W+:ADDR_W] = cfg_base[t*ADDR_W+:ADDR_W] + 1'b1;
        apply_and_check();
        all_legal();  // a stream failing C3 still overlaps
        cfg_frame_len[s*ADDR_W+:ADDR_W] = cfg_frame_len[s*ADDR_W+:ADDR_W] + 1'b1;
        cfg_base[s*ADDR_W+:ADDR_W] = cfg_base[t*ADDR_W+:ADDR_W];
        apply_and_check();
        all_legal();  // a disabled stream overlaps nothing
        cfg_base[s*ADDR_W+:ADDR_W] = cfg_base[t*ADDR_W+:ADDR_W];
        cfg_enable[t] = 0;
        apply_and_check();
      end
    end
    cfg_enable = '0;
    apply_and_check();
    // Consecutive applies.
    random_cfg();
    cfg_apply = 1;
    step();
    random_cfg();
    step();
    cfg_apply = 0;
    step();
    step();
    // Random.
    for (int i = 0; i < RANDOM_CYCLES; i++) begin
      if ($urandom_range(0, 3) == 0) random_cfg();
      cfg_apply = $urandom_range(0, 5) == 0;
      if ($urandom_range(0, 999) == 0) begin
        rst_n = 0;
        cov_reset++;
      end else rst_n = 1;
      step();
    end
    rst_n = 1;
    cfg_apply = 0;
    step();
    step();
    begin
      static string why = "";
      foreach (evals[i]) if (evals[i] == 0) why = {why, $sformatf(" output %0d never checked;", i)};
      foreach (cov_check[k])
      if (cov_check[k] == 0) why = {why, $sformatf(" C%0d never failed;", k + 1)};
      foreach (cov_evt_stream[s])
      if (cov_evt_stream[s] == 0) why = {why, $sformatf(" no event naming stream %0d;", s)};
      if (cov_pass == 0) why = {why, " no passing check;"};
      if (cov_back_to_back == 0) why = {why, " no consecutive applies;"};
      if (cov_reset == 0) why = {why, " no reset in operation;"};
      if (errors != 0) why = {why, $sformatf(" %0d mismatches;", errors)};
      $display(
          "tb_dfs_config: %0d cycles, %0d checks; C1..C5 failed %0d %0d %0d %0d %0d, passed %0d",
          cycle, checks, cov_check[0], cov_check[1], cov_check[2], cov_check[3], cov_check[4],
          cov_pass);
      if (why == "") $display("TEST PASSED: tb_dfs_config checks=%0d", checks);
      else begin
        $display("TEST FAILED: tb_dfs_config%s", why);
        $fatal(1, "tb_dfs_config");
      end
    end
    $finish;
  end
endmodule
