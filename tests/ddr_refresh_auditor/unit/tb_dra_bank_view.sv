// Unit bench of dra_bank_view: every state transition of the open-bank view,
// BANK_OPEN only for a provably OPEN bank and only once applied, the lowest
// OPEN bank, against a model of the specification's view table.
module tb_dra_bank_view #(
    parameter int BANKS = 16
);
  localparam int BA_W = $clog2(BANKS);
  localparam int CYCLES = 20000;
  localparam int WATCHDOG = 40000;
  localparam int UNKNOWN = 0;
  localparam int CLOSED = 1;
  localparam int OPEN = 2;

  logic             clk;
  logic             rst_n;
  logic             dev_reset;
  logic             applied;
  logic             cmd_act;
  logic             cmd_pre;
  logic             cmd_pall;
  logic             cmd_ref;
  logic [ BA_W-1:0] cmd_bank;
  wire  [BANKS-1:0] bank_open;
  wire  [BANKS-1:0] bank_unknown;
  wire              bank_open_evt;
  wire  [ BA_W-1:0] open_bank;

  dra_bank_view #(
      .BANKS(BANKS)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .dev_reset    (dev_reset),
      .applied      (applied),
      .cmd_act      (cmd_act),
      .cmd_pre      (cmd_pre),
      .cmd_pall     (cmd_pall),
      .cmd_ref      (cmd_ref),
      .cmd_bank     (cmd_bank),
      .bank_open    (bank_open),
      .bank_unknown (bank_unknown),
      .bank_open_evt(bank_open_evt),
      .open_bank    (open_bank)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    #(10 * WATCHDOG);
    $display("TEST FAILED: tb_dra_bank_view watchdog after %0d cycles", WATCHDOG);
    $fatal(1, "watchdog");
  end

  int          m_state                                                 [BANKS];
  bit          m_known;
  int          cycle;
  int unsigned n_fails;
  int unsigned n_checks                                                [string];
  int unsigned n_trans                                                 [    3]  [3];
  int unsigned n_events;
  int unsigned n_unjudged;  // REFRESH with UNKNOWN banks and none OPEN

  function automatic void check(string name, logic [63:0] got, logic [63:0] exp);
    if (!n_checks.exists(name)) n_checks[name] = 0;
    n_checks[name]++;
    if (got !== exp) begin
      n_fails++;
      if (n_fails <= 20)
        $display("[%0d] MISMATCH %s: expected 0x%0h got 0x%0h", cycle, name, exp, got);
    end
  endfunction

  // kind: 0 none, 1 ACTIVATE, 2 PRECHARGE, 3 PRECHARGE_ALL, 4 REFRESH; the
  // decoder never flags a command in a device reset cycle.
  task automatic one_cycle(bit rst, bit dev, bit app, int kind, logic [BA_W-1:0] bank);
    logic [BANKS-1:0] exp_open;
    logic [BANKS-1:0] exp_unknown;
    bit               any_open;
    int               lowest;
    int               prior       [BANKS];
    rst_n = rst;
    dev_reset = dev;
    applied = app;
    cmd_act = !dev && kind == 1;
    cmd_pre = !dev && kind == 2;
    cmd_pall = !dev && kind == 3;
    cmd_ref = !dev && kind == 4;
    cmd_bank = bank;
    #3;
    if (m_known) begin
      any_open = 0;
      lowest   = 0;
      for (int b = BANKS - 1; b >= 0; b--) begin
        exp_open[b] = m_state[b] == OPEN;
        exp_unknown[b] = m_state[b] == UNKNOWN;
        if (m_state[b] == OPEN) begin
          any_open = 1;
          lowest   = b;
        end
      end
      check("bank_open", 64'(bank_open), 64'(exp_open));
      check("bank_unknown", 64'(bank_unknown), 64'(exp_unknown));
      check("bank_open_evt", 64'(bank_open_evt), 64'(app && cmd_ref && any_open));
      check("open_bank", 64'(open_bank), 64'(lowest));
      if (app && cmd_ref && any_open) n_events++;
      if (app && cmd_ref && !any_open && exp_unknown != '0) n_unjudged++;
    end
    @(posedge clk);
    foreach (m_state[b]) prior[b] = m_state[b];
    if (!rst) begin
      foreach (m_state[b]) m_state[b] = UNKNOWN;
      m_known = 1;
    end else if (dev) foreach (m_state[b]) m_state[b] = CLOSED;
    else if (cmd_act) m_state[bank] = OPEN;
    else if (cmd_pre) m_state[bank] = CLOSED;
    else if (cmd_pall) foreach (m_state[b]) m_state[b] = CLOSED;
    else if (cmd_ref) foreach (m_state[b]) if (m_state[b] == OPEN) m_state[b] = UNKNOWN;
    if (m_known) foreach (m_state[b]) n_trans[prior[b]][m_state[b]]++;
    cycle++;
    #1;
  endtask

  function automatic logic [BA_W-1:0] rnd_bank();
    return BA_W'($urandom_range(BANKS - 1, 0));
  endfunction

  initial begin
    int unsigned seed;
    string       missing;
    bit          app;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    m_known = 0;
    cycle = 0;
    n_fails = 0;
    n_events = 0;
    n_unjudged = 0;
    foreach (n_trans[i, j]) n_trans[i][j] = 0;
    #1;
    repeat (2) one_cycle(0, 0, 0, 0, 0);
    // Directed: not applied, REFRESH with a bank OPEN is not judged.
    one_cycle(1, 0, 0, 3, 0);
    one_cycle(1, 0, 0, 1, 1);
    one_cycle(1, 0, 0, 4, 0);
    // Late attach: UNKNOWN banks, REFRESH judged only once one is OPEN.
    one_cycle(0, 0, 0, 0, 0);
    one_cycle(1, 0, 1, 4, 0);
    one_cycle(1, 0, 1, 2, 0);
    one_cycle(1, 0, 1, 4, 0);
    one_cycle(1, 0, 1, 1, BA_W'(BANKS - 1));
    one_cycle(1, 0, 1, 1, 0);
    one_cycle(1, 0, 1, 1, 0);
    one_cycle(1, 0, 1, 4, 0);
    one_cycle(1, 0, 1, 1, BA_W'(BANKS / 2));
    one_cycle(1, 1, 1, 1, 0);
    one_cycle(1, 0, 1, 4, 0);
    // Every bank opened alone, each lowest OPEN bank seen by a REFRESH.
    for (int b = 0; b < BANKS; b++) begin
      one_cycle(1, 0, 1, 3, 0);
      for (int c = BANKS - 1; c >= b; c--) one_cycle(1, 0, 1, 1, BA_W'(c));
      one_cycle(1, 0, 1, 4, 0);
    end
    // Random traffic, resets and device resets now and then.
    app = 1;
    for (int i = 0; i < CYCLES; i++) begin
      int pick;
      int kind;
      bit rst;
      pick = $urandom_range(99, 0);
      kind = pick < 30 ? 1 : pick < 45 ? 2 : pick < 50 ? 3 : pick < 65 ? 4 : 0;
      rst  = $urandom_range(500, 0) != 0;
      if (!rst) app = 0;
      else if ($urandom_range(50, 0) == 0) app = 1;
      one_cycle(rst, $urandom_range(100, 0) == 0, app, kind, rnd_bank());
    end
    one_cycle(1, 0, 1, 0, 0);
    $display(
        "tb_dra_bank_view: %0d cycles, %0d mismatches, %0d BANK_OPEN events, %0d unjudged REFRESH",
        cycle, n_fails, n_events, n_unjudged);
    foreach (n_checks[name]) $display("  check %-14s evaluated %0d", name, n_checks[name]);
    missing = "";
    if (n_checks.num() != 4) missing = " a check never evaluated;";
    if (n_events == 0 || n_unjudged == 0)
      missing = {missing, " no BANK_OPEN or no unjudged REFRESH;"};
    // Every transition the table allows: C to U only by a block reset.
    foreach (n_trans[i, j]) begin
      $display("  transition %0d -> %0d: %0d", i, j, n_trans[i][j]);
      if (n_trans[i][j] == 0) missing = {missing, $sformatf(" transition %0d->%0d never;", i, j)};
    end
    if (n_fails != 0 || missing != "") begin
      $display("TEST FAILED: tb_dra_bank_view seed=%0d %0d mismatches%s", seed, n_fails, missing);
      $fatal(1, "tb_dra_bank_view");
    end
    $display("TEST PASSED: tb_dra_bank_view seed=%0d", seed);
    $finish;
  end
endmodule
