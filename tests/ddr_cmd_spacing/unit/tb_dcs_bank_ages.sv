// Unit bench for dcs_bank_ages: per bank the ACTIVATE, PRECHARGE, READ and
// WRITE ages with their witnessed bits, looked up by the command's bank. The
// model keeps the cycle number of each event and subtracts, capped at AGE_MAX.
module tb_dcs_bank_ages #(
    parameter int BANKS = 16,
    parameter int BA_W  = 4,
    parameter int FIG_W = 8
);
  localparam int WATCHDOG_CYCLES = 200000;
  localparam int RANDOM_CYCLES = 40000;
  localparam int MAX_SHOWN = 20;
  localparam int AGE_MAX = (1 << FIG_W) - 1;
  localparam int EVENTS = 4;  // ACTIVATE, PRECHARGE, READ, WRITE
  localparam longint LONG_AGO = -(longint'(1) << 40);

  logic             clk;
  logic             rst_n;
  logic             dev_reset;
  logic [ BA_W-1:0] cmd_bank;
  logic             cmd_act;
  logic             cmd_rd;
  logic             cmd_wr;
  logic             cmd_pre;
  logic             cmd_pall;
  wire  [FIG_W-1:0] bank_act_age;
  wire              bank_act_wit;
  wire  [FIG_W-1:0] bank_pre_age;
  wire              bank_pre_wit;
  wire  [FIG_W-1:0] bank_rd_age;
  wire              bank_rd_wit;
  wire  [FIG_W-1:0] bank_wr_age;
  wire              bank_wr_wit;

  dcs_bank_ages #(
      .BANKS(BANKS),
      .BA_W (BA_W),
      .FIG_W(FIG_W)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .dev_reset   (dev_reset),
      .cmd_bank    (cmd_bank),
      .cmd_act     (cmd_act),
      .cmd_rd      (cmd_rd),
      .cmd_wr      (cmd_wr),
      .cmd_pre     (cmd_pre),
      .cmd_pall    (cmd_pall),
      .bank_act_age(bank_act_age),
      .bank_act_wit(bank_act_wit),
      .bank_pre_age(bank_pre_age),
      .bank_pre_wit(bank_pre_wit),
      .bank_rd_age (bank_rd_age),
      .bank_rd_wit (bank_rd_wit),
      .bank_wr_age (bank_wr_age),
      .bank_wr_wit (bank_wr_wit)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("TEST FAILED: tb_dcs_bank_ages watchdog after %0d cycles", WATCHDOG_CYCLES);
    $finish;
  end

  // Model: cycle c is the one after edge c; an age in cycle c is c - base.
  longint cyc;
  bit     synced;
  longint base                                        [BANKS][EVENTS];
  bit     wit                                         [BANKS][EVENTS];

  int     checks;
  int     errors;
  int     sat_seen;  // witnessed ages seen at AGE_MAX
  int     unwit_seen;
  int     pall_seen;
  int     dev_seen;

  function automatic int age_of(logic [BA_W-1:0] bank, logic [1:0] ev);
    longint d = cyc - base[bank][ev];
    return d > longint'(AGE_MAX) ? AGE_MAX : int'(d);
  endfunction

  task automatic check(string what, logic [31:0] got, logic [31:0] exp);
    checks++;
    if (got !== exp) begin
      errors++;
      if (errors <= MAX_SHOWN)
        $display(
            "[%0d] MISMATCH %s bank %0d: expected 0x%0h got 0x%0h", cyc, what, cmd_bank, exp, got
        );
    end
  endtask

  task automatic compare();
    logic [BA_W-1:0] b = cmd_bank;
    if (!synced) return;
    check("bank_act_wit", 32'(bank_act_wit), 32'(wit[b][0]));
    check("bank_pre_wit", 32'(bank_pre_wit), 32'(wit[b][1]));
    check("bank_rd_wit", 32'(bank_rd_wit), 32'(wit[b][2]));
    check("bank_wr_wit", 32'(bank_wr_wit), 32'(wit[b][3]));
    check("bank_act_age", 32'(bank_act_age), 32'(age_of(b, 0)));
    check("bank_pre_age", 32'(bank_pre_age), 32'(age_of(b, 1)));
    check("bank_rd_age", 32'(bank_rd_age), 32'(age_of(b, 2)));
    check("bank_wr_age", 32'(bank_wr_age), 32'(age_of(b, 3)));
    for (int e = 0; e < EVENTS; e++) begin
      if (wit[b][e] && age_of(b, 2'(e)) == AGE_MAX) sat_seen++;
      if (!wit[b][e]) unwit_seen++;
    end
  endtask

  // The model's edge: block reset, then device reset, then this cycle's events.
  task automatic model_edge();
    cyc++;
    if (!rst_n) begin
      synced = 1;
      for (int b = 0; b < BANKS; b++)
      for (int e = 0; e < EVENTS; e++) begin
        base[b][e] = cyc;
        wit[b][e]  = 0;
      end
      return;
    end
    if (dev_reset) begin
      dev_seen++;
      for (int b = 0; b < BANKS; b++)
      for (int e = 0; e < EVENTS; e++) begin
        base[b][e] = LONG_AGO;
        wit[b][e]  = 1;
      end
      return;
    end
    if (cmd_act) begin
      base[cmd_bank][0] = cyc - 1;
      wit[cmd_bank][0]  = 1;
    end
    if (cmd_pre) begin
      base[cmd_bank][1] = cyc - 1;
      wit[cmd_bank][1]  = 1;
    end
    if (cmd_pall) begin
      pall_seen++;
      for (int b = 0; b < BANKS; b++) begin
        base[b][1] = cyc - 1;
        wit[b][1]  = 1;
      end
    end
    if (cmd_rd) begin
      base[cmd_bank][2] = cyc - 1;
      wit[cmd_bank][2]  = 1;
    end
    if (cmd_wr) begin
      base[cmd_bank][3] = cyc - 1;
      wit[cmd_bank][3]  = 1;
    end
  endtask

  // One cycle: inputs after the falling edge, outputs compared, model edge.
  // `kind`: 0 none, 1 ACTIVATE, 2 READ, 3 WRITE, 4 PRECHARGE, 5 PRECHARGE_ALL.
  task automatic cycle(bit rst, bit dev, int kind, int unsigned bank);
    @(negedge clk);
    rst_n = !rst;
    dev_reset = dev;
    cmd_bank = BA_W'(bank % BANKS);
    // The decoder raises no command flag during a device reset.
    cmd_act = !dev && kind == 1;
    cmd_rd = !dev && kind == 2;
    cmd_wr = !dev && kind == 3;
    cmd_pre = !dev && kind == 4;
    cmd_pall = !dev && kind == 5;
    #1;
    compare();
    @(posedge clk);
    model_edge();
  endtask

  initial begin
    int unsigned seed;
    rst_n = 0;
    dev_reset = 0;
    cmd_bank = '0;
    {cmd_act, cmd_rd, cmd_wr, cmd_pre, cmd_pall} = '0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cyc = 0;
    synced = 0;
    checks = 0;
    errors = 0;
    sat_seen = 0;
    unwit_seen = 0;
    pall_seen = 0;
    dev_seen = 0;
    // Directed: reset, every bank unwitnessed and counting; one event of each
    // kind per bank; PRECHARGE_ALL; a long quiet stretch to saturation; a
    // device reset; a reset in operation.
    repeat (3) cycle(1, 0, 0, 0);
    for (int b = 0; b < BANKS; b++) cycle(0, 0, 0, b);
    for (int b = 0; b < BANKS; b++) for (int k = 1; k <= 4; k++) cycle(0, 0, k, b);
    cycle(0, 0, 5, 0);
    for (int i = 0; i < AGE_MAX + 20; i++) cycle(0, 0, 0, i % BANKS);
    cycle(0, 1, 1, 0);
    for (int b = 0; b < BANKS; b++) cycle(0, 0, 0, b);
    cycle(0, 0, 1, 1);
    cycle(1, 1, 1, 1);
    for (int b = 0; b < BANKS; b++) cycle(0, 0, 0, b);
    // Random: commands, quiet stretches, device resets, block resets.
    for (int i = 0; i < RANDOM_CYCLES; i++) begin
      automatic int pick = $urandom_range(999, 0);
      if (pick < 2) cycle(1, $urandom_range(1, 0) != 0, 0, $urandom_range(BANKS - 1, 0));
      else if (pick < 6) cycle(0, 1, 0, $urandom_range(BANKS - 1, 0));
      else if (pick < 8)
        for (int q = 0; q < AGE_MAX + 5; q++) cycle(0, 0, 0, $urandom_range(BANKS - 1, 0));
      else cycle(0, 0, int'($urandom_range(5, 0)), $urandom_range(BANKS - 1, 0));
    end
    $display(
        "tb_dcs_bank_ages: %0d checks, %0d mismatches; saturated %0d, unwitnessed %0d, PREA %0d, device resets %0d",
        checks, errors, sat_seen, unwit_seen, pall_seen, dev_seen);
    if (errors == 0 && checks > 0 && sat_seen > 0 && unwit_seen > 0 && pall_seen > 0 && dev_seen > 0)
      $display("TEST PASSED: tb_dcs_bank_ages checks=%0d", checks);
    else $display("TEST FAILED: tb_dcs_bank_ages errors=%0d checks=%0d", errors, checks);
    $finish;
  end
endmodule
