// Unit bench for dcs_global_ages: the global ages, the ACTIVATE history with the
// RRD and FAW ages of the command's bank, and the last-ACTIVATE, READ and WRITE
// banks. The model keeps cycle numbers (the last four ACTIVATEs, the last
// ACTIVATE of every bank) and subtracts, capped at AGE_MAX.
module tb_dcs_global_ages #(
    parameter int BA_W  = 4,
    parameter int FIG_W = 8
);
  localparam int WATCHDOG_CYCLES = 200000;
  localparam int RANDOM_CYCLES = 40000;
  localparam int MAX_SHOWN = 20;
  localparam int BANKS = 1 << BA_W;
  localparam int AGE_MAX = (1 << FIG_W) - 1;
  localparam longint LONG_AGO = -(longint'(1) << 40);
  // Global ages: column, READ, WRITE, REFRESH, MODE_WRITE, XPR.
  localparam logic [2:0] G_COL = 3'd0;
  localparam logic [2:0] G_RD = 3'd1;
  localparam logic [2:0] G_WR = 3'd2;
  localparam logic [2:0] G_REF = 3'd3;
  localparam logic [2:0] G_MRW = 3'd4;
  localparam logic [2:0] G_XPR = 3'd5;
  localparam int GLOBALS = 6;

  logic             clk;
  logic             rst_n;
  logic             dev_reset;
  logic [ BA_W-1:0] cmd_bank;
  logic             cmd_act;
  logic             cmd_rd;
  logic             cmd_wr;
  logic             cmd_ref;
  logic             cmd_mrw;
  wire  [FIG_W-1:0] last_act_age;
  wire              last_act_wit;
  wire  [ BA_W-1:0] last_act_bank;
  wire  [FIG_W-1:0] rrd_age;
  wire              rrd_wit;
  wire  [FIG_W-1:0] faw_age;
  wire              faw_wit;
  wire  [FIG_W-1:0] last_col_age;
  wire              last_col_wit;
  wire  [FIG_W-1:0] last_rd_age;
  wire              last_rd_wit;
  wire  [ BA_W-1:0] last_rd_bank;
  wire  [FIG_W-1:0] last_wr_age;
  wire              last_wr_wit;
  wire  [ BA_W-1:0] last_wr_bank;
  wire  [FIG_W-1:0] last_ref_age;
  wire              last_ref_wit;
  wire  [FIG_W-1:0] last_mrw_age;
  wire              last_mrw_wit;
  wire  [FIG_W-1:0] xpr_age;
  wire              xpr_wit;

  dcs_global_ages #(
      .BA_W (BA_W),
      .FIG_W(FIG_W)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .dev_reset    (dev_reset),
      .cmd_bank     (cmd_bank),
      .cmd_act      (cmd_act),
      .cmd_rd       (cmd_rd),
      .cmd_wr       (cmd_wr),
      .cmd_ref      (cmd_ref),
      .cmd_mrw      (cmd_mrw),
      .last_act_age (last_act_age),
      .last_act_wit (last_act_wit),
      .last_act_bank(last_act_bank),
      .rrd_age      (rrd_age),
      .rrd_wit      (rrd_wit),
      .faw_age      (faw_age),
      .faw_wit      (faw_wit),
      .last_col_age (last_col_age),
      .last_col_wit (last_col_wit),
      .last_rd_age  (last_rd_age),
      .last_rd_wit  (last_rd_wit),
      .last_rd_bank (last_rd_bank),
      .last_wr_age  (last_wr_age),
      .last_wr_wit  (last_wr_wit),
      .last_wr_bank (last_wr_bank),
      .last_ref_age (last_ref_age),
      .last_ref_wit (last_ref_wit),
      .last_mrw_age (last_mrw_age),
      .last_mrw_wit (last_mrw_wit),
      .xpr_age      (xpr_age),
      .xpr_wit      (xpr_wit)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("TEST FAILED: tb_dcs_global_ages watchdog after %0d cycles", WATCHDOG_CYCLES);
    $finish;
  end

  // Model: cycle c is the one after edge c; an age in cycle c is c - base.
  longint cyc;
  bit synced;
  longint g_base[GLOBALS];
  bit g_wit[GLOBALS];
  longint hist_base[4];  // the last four ACTIVATEs, newest first
  bit hist_wit[4];
  longint bank_act[int];  // per bank: last ACTIVATE (a missing key: not witnessed)
  int act_bank;
  int rd_bank;
  int wr_bank;

  int checks;
  int errors;
  int faw_judged;  // cycles with the FAW age witnessed
  int rrd_other;  // RRD looked up for the last-activated bank, witnessed
  int sat_seen;

  function automatic int age(longint b);
    longint d = cyc - b;
    return d > longint'(AGE_MAX) ? AGE_MAX : int'(d);
  endfunction

  task automatic check(string what, logic [31:0] got, logic [31:0] exp);
    checks++;
    if (got !== exp) begin
      errors++;
      if (errors <= MAX_SHOWN)
        $display(
            "[%0d] MISMATCH %s (bank %0d): expected 0x%0h got 0x%0h", cyc, what, cmd_bank, exp, got
        );
    end
  endtask

  task automatic compare();
    bit     other_seen = 0;
    longint other_at = 0;
    if (!synced) return;
    // The latest ACTIVATE to any bank but the command's.
    foreach (bank_act[b])
      if (b != int'(cmd_bank) && (!other_seen || bank_act[b] > other_at)) begin
        other_seen = 1;
        other_at   = bank_act[b];
      end
    check("last_act_wit", 32'(last_act_wit), 32'(hist_wit[0]));
    check("last_act_age", 32'(last_act_age), 32'(age(hist_base[0])));
    check("last_act_bank", 32'(last_act_bank), 32'(act_bank));
    check("faw_wit", 32'(faw_wit), 32'(hist_wit[3]));
    if (hist_wit[3]) begin
      check("faw_age", 32'(faw_age), 32'(age(hist_base[3])));
      faw_judged++;
    end
    check("rrd_wit", 32'(rrd_wit), 32'(other_seen));
    if (other_seen) begin
      check("rrd_age", 32'(rrd_age), 32'(age(other_at)));
      if (int'(cmd_bank) == act_bank) rrd_other++;
    end
    check("last_col_wit", 32'(last_col_wit), 32'(g_wit[G_COL]));
    check("last_col_age", 32'(last_col_age), 32'(age(g_base[G_COL])));
    check("last_rd_wit", 32'(last_rd_wit), 32'(g_wit[G_RD]));
    check("last_rd_age", 32'(last_rd_age), 32'(age(g_base[G_RD])));
    check("last_rd_bank", 32'(last_rd_bank), 32'(rd_bank));
    check("last_wr_wit", 32'(last_wr_wit), 32'(g_wit[G_WR]));
    check("last_wr_age", 32'(last_wr_age), 32'(age(g_base[G_WR])));
    check("last_wr_bank", 32'(last_wr_bank), 32'(wr_bank));
    check("last_ref_wit", 32'(last_ref_wit), 32'(g_wit[G_REF]));
    check("last_ref_age", 32'(last_ref_age), 32'(age(g_base[G_REF])));
    check("last_mrw_wit", 32'(last_mrw_wit), 32'(g_wit[G_MRW]));
    check("last_mrw_age", 32'(last_mrw_age), 32'(age(g_base[G_MRW])));
    check("xpr_wit", 32'(xpr_wit), 32'(g_wit[G_XPR]));
    check("xpr_age", 32'(xpr_age), 32'(age(g_base[G_XPR])));
    if (g_wit[G_XPR] && age(g_base[G_XPR]) == AGE_MAX) sat_seen++;
  endtask

  function automatic void set_global(logic [2:0] g);
    g_base[g] = cyc - 1;
    g_wit[g]  = 1;
  endfunction

  task automatic model_edge();
    cyc++;
    if (!rst_n) begin
      synced = 1;
      foreach (g_base[g]) begin
        g_base[g] = cyc;
        g_wit[g]  = 0;
      end
      foreach (hist_base[i]) begin
        hist_base[i] = cyc;
        hist_wit[i]  = 0;
      end
      bank_act.delete();
      act_bank = 0;
      rd_bank  = 0;
      wr_bank  = 0;
      return;
    end
    if (dev_reset) begin
      foreach (g_base[g]) begin
        g_base[g] = LONG_AGO;
        g_wit[g]  = 1;
      end
      // The XPR age restarts from 0 at every device-reset cycle.
      g_base[G_XPR] = cyc;
      foreach (hist_base[i]) begin
        hist_base[i] = LONG_AGO;
        hist_wit[i]  = 1;
      end
      for (int b = 0; b < BANKS; b++) bank_act[b] = LONG_AGO;
      act_bank = 0;
      rd_bank  = 0;
      wr_bank  = 0;
      return;
    end
    if (cmd_act) begin
      for (int i = 3; i > 0; i--) begin
        hist_base[i] = hist_base[i-1];
        hist_wit[i]  = hist_wit[i-1];
      end
      hist_base[0] = cyc - 1;
      hist_wit[0] = 1;
      bank_act[int'(cmd_bank)] = cyc - 1;
      act_bank = int'(cmd_bank);
    end
    if (cmd_rd) begin
      set_global(G_RD);
      set_global(G_COL);
      rd_bank = int'(cmd_bank);
    end
    if (cmd_wr) begin
      set_global(G_WR);
      set_global(G_COL);
      wr_bank = int'(cmd_bank);
    end
    if (cmd_ref) set_global(G_REF);
    if (cmd_mrw) set_global(G_MRW);
  endtask

  // `kind`: 0 none, 1 ACTIVATE, 2 READ, 3 WRITE, 4 REFRESH, 5 MODE_WRITE.
  task automatic cycle(bit rst, bit dev, int kind, int unsigned bank);
    @(negedge clk);
    rst_n = !rst;
    dev_reset = dev;
    cmd_bank = BA_W'(bank % BANKS);
    cmd_act = !dev && kind == 1;
    cmd_rd = !dev && kind == 2;
    cmd_wr = !dev && kind == 3;
    cmd_ref = !dev && kind == 4;
    cmd_mrw = !dev && kind == 5;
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
    {cmd_act, cmd_rd, cmd_wr, cmd_ref, cmd_mrw} = '0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cyc = 0;
    synced = 0;
    checks = 0;
    errors = 0;
    faw_judged = 0;
    rrd_other = 0;
    sat_seen = 0;
    // Directed: after reset nothing witnessed; ACTIVATEs to the same bank, then
    // others (RRD of the last bank needs another bank's ACTIVATE); four and more
    // ACTIVATEs; every global event; a device reset and its release to saturation.
    repeat (3) cycle(1, 0, 0, 0);
    for (int b = 0; b < BANKS; b++) cycle(0, 0, 0, b);
    cycle(0, 0, 1, 0);
    for (int b = 0; b < BANKS; b++) cycle(0, 0, 0, b);
    cycle(0, 0, 1, 0);
    cycle(0, 0, 0, 0);
    cycle(0, 0, 1, 1);
    for (int b = 0; b < BANKS; b++) cycle(0, 0, 0, b);
    for (int i = 0; i < 6; i++) cycle(0, 0, 1, 2 + i);
    for (int k = 2; k <= 5; k++) cycle(0, 0, k, 3);
    cycle(0, 1, 0, 0);
    cycle(0, 1, 1, 0);
    for (int i = 0; i < AGE_MAX + 10; i++) cycle(0, 0, 0, i);
    cycle(0, 0, 1, 5);
    cycle(0, 0, 1, 5);
    for (int b = 0; b < BANKS; b++) cycle(0, 0, 0, b);
    // Random.
    for (int i = 0; i < RANDOM_CYCLES; i++) begin
      automatic int pick = $urandom_range(999, 0);
      if (pick < 2) cycle(1, 0, 0, $urandom);
      else if (pick < 6) cycle(0, 1, 0, $urandom);
      else if (pick < 8) for (int q = 0; q < AGE_MAX + 5; q++) cycle(0, 0, 0, $urandom);
      else if (pick < 300) cycle(0, 0, 1, $urandom_range(3, 0));
      else cycle(0, 0, $urandom_range(5, 0), $urandom);
    end
    $display(
        "tb_dcs_global_ages: %0d checks, %0d mismatches; FAW witnessed %0d, RRD of the last bank %0d, XPR saturated %0d",
        checks, errors, faw_judged, rrd_other, sat_seen);
    if (errors == 0 && checks > 0 && faw_judged > 0 && rrd_other > 0 && sat_seen > 0)
      $display("TEST PASSED: tb_dcs_global_ages checks=%0d", checks);
    else $display("TEST FAILED: tb_dcs_global_ages errors=%0d checks=%0d", errors, checks);
    $finish;
  end
endmodule
