// Unit bench for dcs_rule_compare: the fifteen parallel compares, the observed
// and broken masks, every rule's spacing, the record's bank and lowest spacing,
// registered into S2; checked against the specification's rule table.
module tb_dcs_rule_compare #(
    parameter int BA_W  = 4,
    parameter int FIG_W = 8,
    parameter int TS_W  = 16
);
  localparam int WATCHDOG_CYCLES = 200000;
  localparam int RANDOM_CYCLES = 60000;
  localparam int MAX_SHOWN = 20;
  localparam int RULES = 15;
  localparam int AGE_MAX = (1 << FIG_W) - 1;
  // Rule codes and kinds from the specification.
  localparam int RCD = 0, RP = 1, RAS = 2, RC = 3, RRD = 4, FAW = 5, CCD = 6, RTW = 7;
  localparam int WTR = 8, WRR = 9, RTP = 10, RFC = 11, MRD = 12, MOD = 13, XPR = 14;
  localparam int K_ACT = 2, K_RD = 3, K_WR = 4, K_PRE = 5, K_PREA = 6, K_MRW = 8;
  // Ages driven into the unit, by source.
  localparam int A_BANK_ACT = 0, A_BANK_PRE = 1, A_BANK_RD = 2, A_BANK_WR = 3, A_LAST_ACT = 4;
  localparam int A_RRD = 5, A_FAW = 6, A_COL = 7, A_RD = 8, A_WR = 9, A_REF = 10, A_MRW = 11;
  localparam int A_XPR = 12, AGES = 13;

  logic                   clk;
  logic                   rst_n;
  logic [            3:0] cmd_kind;
  logic [       BA_W-1:0] cmd_bank;
  logic                   cmd_any;
  logic                   cmd_act;
  logic                   cmd_rd;
  logic                   cmd_wr;
  logic                   cmd_pre;
  logic                   cmd_pall;
  logic                   cmd_mrw;
  logic [      FIG_W-1:0] age_in          [AGES];
  logic                   wit_in          [AGES];
  logic [       BA_W-1:0] last_act_bank;
  logic [       BA_W-1:0] last_rd_bank;
  logic [       BA_W-1:0] last_wr_bank;
  logic [      RULES-1:0] judge_en;
  logic [RULES*FIG_W-1:0] fig_flat;
  logic [       TS_W-1:0] ts_now;
  wire                    s2_cmd;
  wire  [            3:0] s2_kind;
  wire  [       BA_W-1:0] s2_bank;
  wire  [       TS_W-1:0] s2_ts;
  wire  [      RULES-1:0] s2_observed;
  wire  [      RULES-1:0] s2_broken;
  wire  [RULES*FIG_W-1:0] s2_spacing_flat;
  wire  [      FIG_W-1:0] s2_low_spacing;

  dcs_rule_compare #(
      .BA_W (BA_W),
      .FIG_W(FIG_W),
      .TS_W (TS_W)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .cmd_kind       (cmd_kind),
      .cmd_bank       (cmd_bank),
      .cmd_any        (cmd_any),
      .cmd_act        (cmd_act),
      .cmd_rd         (cmd_rd),
      .cmd_wr         (cmd_wr),
      .cmd_pre        (cmd_pre),
      .cmd_pall       (cmd_pall),
      .cmd_mrw        (cmd_mrw),
      .bank_act_age   (age_in[A_BANK_ACT]),
      .bank_act_wit   (wit_in[A_BANK_ACT]),
      .bank_pre_age   (age_in[A_BANK_PRE]),
      .bank_pre_wit   (wit_in[A_BANK_PRE]),
      .bank_rd_age    (age_in[A_BANK_RD]),
      .bank_rd_wit    (wit_in[A_BANK_RD]),
      .bank_wr_age    (age_in[A_BANK_WR]),
      .bank_wr_wit    (wit_in[A_BANK_WR]),
      .last_act_age   (age_in[A_LAST_ACT]),
      .last_act_wit   (wit_in[A_LAST_ACT]),
      .last_act_bank  (last_act_bank),
      .rrd_age        (age_in[A_RRD]),
      .rrd_wit        (wit_in[A_RRD]),
      .faw_age        (age_in[A_FAW]),
      .faw_wit        (wit_in[A_FAW]),
      .last_col_age   (age_in[A_COL]),
      .last_col_wit   (wit_in[A_COL]),
      .last_rd_age    (age_in[A_RD]),
      .last_rd_wit    (wit_in[A_RD]),
      .last_rd_bank   (last_rd_bank),
      .last_wr_age    (age_in[A_WR]),
      .last_wr_wit    (wit_in[A_WR]),
      .last_wr_bank   (last_wr_bank),
      .last_ref_age   (age_in[A_REF]),
      .last_ref_wit   (wit_in[A_REF]),
      .last_mrw_age   (age_in[A_MRW]),
      .last_mrw_wit   (wit_in[A_MRW]),
      .xpr_age        (age_in[A_XPR]),
      .xpr_wit        (wit_in[A_XPR]),
      .judge_en       (judge_en),
      .fig_flat       (fig_flat),
      .ts_now         (ts_now),
      .s2_cmd         (s2_cmd),
      .s2_kind        (s2_kind),
      .s2_bank        (s2_bank),
      .s2_ts          (s2_ts),
      .s2_observed    (s2_observed),
      .s2_broken      (s2_broken),
      .s2_spacing_flat(s2_spacing_flat),
      .s2_low_spacing (s2_low_spacing)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("TEST FAILED: tb_dcs_rule_compare watchdog after %0d cycles", WATCHDOG_CYCLES);
    $finish;
  end

  // The prediction for the S2 registers after the coming edge.
  typedef struct {
    bit             valid;
    bit             reset;
    bit             cmd;
    int             kind;
    int             bank;
    int             ts;
    bit [RULES-1:0] observed;
    bit [RULES-1:0] broken;
    int             spacing[RULES];
    int             low;
  } s2_t;

  s2_t pred;
  int  checks;
  int  errors;
  int  broken_seen     [RULES];
  int  edge_f1         [RULES];  // broken at spacing F-1
  int  edge_f          [RULES];  // met at spacing F while judged
  int  unwitnessed     [RULES];
  int  prea_bank_swaps;
  int  multi_rule;

  task automatic check(string what, logic [31:0] got, logic [31:0] exp);
    checks++;
    if (got !== exp) begin
      errors++;
      if (errors <= MAX_SHOWN)
        $display("[%0t] MISMATCH %s: expected 0x%0h got 0x%0h", $time, what, exp, got);
    end
  endtask

  // Which age each rule reads for this command; -1 when the command is not a "to" command.
  function automatic int source(int rule, int kind);
    bit col = kind == K_RD || kind == K_WR;
    bit any = kind != 0 && kind != 1;
    case (rule)
      RCD: return col ? A_BANK_ACT : -1;
      RP: return kind == K_ACT ? A_BANK_PRE : -1;
      RAS: return kind == K_PRE ? A_BANK_ACT : (kind == K_PREA ? A_LAST_ACT : -1);
      RC: return kind == K_ACT ? A_BANK_ACT : -1;
      RRD: return kind == K_ACT ? A_RRD : -1;
      FAW: return kind == K_ACT ? A_FAW : -1;
      CCD: return col ? A_COL : -1;
      RTW: return kind == K_WR ? A_RD : -1;
      WTR: return kind == K_RD ? A_WR : -1;
      WRR: return kind == K_PRE ? A_BANK_WR : (kind == K_PREA ? A_WR : -1);
      RTP: return kind == K_PRE ? A_BANK_RD : (kind == K_PREA ? A_RD : -1);
      RFC: return any ? A_REF : -1;
      MRD: return kind == K_MRW ? A_MRW : -1;
      MOD: return any && kind != K_MRW ? A_MRW : -1;
      XPR: return any ? A_XPR : -1;
      default: return -1;
    endcase
  endfunction

  function automatic s2_t predict();
    s2_t p;
    int  k = int'(cmd_kind);
    p.valid = 1;
    p.reset = !rst_n;
    p.cmd = k != 0 && k != 1;
    p.kind = k;
    p.bank = int'(cmd_bank);
    p.ts = int'(ts_now);
    p.observed = 0;
    p.broken = 0;
    p.low = 0;
    for (int r = 0; r < RULES; r++) begin
      int src = source(r, k);
      int fig = int'(fig_flat[r*FIG_W+:FIG_W]);
      p.spacing[r] = 0;
      if (src < 0) continue;
      if (!wit_in[src]) begin
        unwitnessed[r]++;
        continue;
      end
      p.observed[r] = 1;
      p.spacing[r]  = int'(age_in[src]);
      p.broken[r]   = judge_en[r] && p.spacing[r] < fig;
      if (judge_en[r] && p.spacing[r] == fig - 1) edge_f1[r]++;
      if (judge_en[r] && p.spacing[r] == fig) edge_f[r]++;
      if (p.broken[r]) broken_seen[r]++;
    end
    if ($countones(p.broken) > 1) multi_rule++;
    for (int r = 0; r < RULES; r++)
    if (p.broken[r]) begin
      p.low = p.spacing[r];
      if (k == K_PREA && (r == RAS || r == WRR || r == RTP)) begin
        p.bank = r == RAS ? int'(last_act_bank) : (r == WRR ? int'(last_wr_bank) : int'(last_rd_bank));
        if (p.bank != int'(cmd_bank)) prea_bank_swaps++;
      end
      break;
    end
    return p;
  endfunction

  task automatic compare();
    if (!pred.valid) return;
    if (pred.reset) begin
      check("s2_cmd after reset", 32'(s2_cmd), 0);
      check("s2_kind after reset", 32'(s2_kind), 0);
      check("s2_bank after reset", 32'(s2_bank), 0);
      check("s2_ts after reset", 32'(s2_ts), 0);
      check("s2_observed after reset", 32'(s2_observed), 0);
      check("s2_broken after reset", 32'(s2_broken), 0);
      check("s2_low_spacing after reset", 32'(s2_low_spacing), 0);
      for (int r = 0; r < RULES; r++)
      check("s2_spacing after reset", 32'(s2_spacing_flat[r*FIG_W+:FIG_W]), 0);
      return;
    end
    check("s2_cmd", 32'(s2_cmd), 32'(pred.cmd));
    check("s2_kind", 32'(s2_kind), 32'(pred.kind));
    check("s2_observed", 32'(s2_observed), 32'(pred.observed));
    check("s2_broken", 32'(s2_broken), 32'(pred.broken));
    if (pred.cmd) begin
      check("s2_bank", 32'(s2_bank), 32'(pred.bank));
      check("s2_ts", 32'(s2_ts), 32'(pred.ts));
    end
    for (int r = 0; r < RULES; r++)
      if (pred.observed[r])
        check($sformatf("s2_spacing[%0d]", r), 32'(s2_spacing_flat[r*FIG_W+:FIG_W]),
              32'(pred.spacing[r]));
    if (pred.broken != 0) check("s2_low_spacing", 32'(s2_low_spacing), 32'(pred.low));
  endtask

  function automatic void set_kind(int k);
    cmd_kind = 4'(k);
    cmd_any  = k != 0 && k != 1;
    cmd_act  = k == K_ACT;
    cmd_rd   = k == K_RD;
    cmd_wr   = k == K_WR;
    cmd_pre  = k == K_PRE;
    cmd_pall = k == K_PREA;
    cmd_mrw  = k == K_MRW;
  endfunction

  // Random ages: around a figure (its edges), saturated, or anywhere.
  function automatic logic [FIG_W-1:0] rnd_age(int fig);
    int pick = $urandom_range(9, 0);
    int a;
    if (pick < 5) a = fig - 2 + int'($urandom_range(4, 0));
    else if (pick < 6) a = AGE_MAX;
    else a = int'($urandom_range(AGE_MAX, 0));
    if (a < 0) a = 0;
    if (a > AGE_MAX) a = AGE_MAX;
    return FIG_W'(a);
  endfunction

  task automatic cycle(bit rst, int kind);
    @(negedge clk);
    #1;
    compare();
    rst_n = !rst;
    set_kind(kind);
    cmd_bank = BA_W'($urandom);
    last_act_bank = BA_W'($urandom);
    last_rd_bank = BA_W'($urandom);
    last_wr_bank = BA_W'($urandom);
    ts_now = TS_W'($urandom);
    for (int r = 0; r < RULES; r++)
      if ($urandom_range(19, 0) == 0) begin
        fig_flat[r*FIG_W+:FIG_W] = FIG_W'($urandom);
        judge_en[r] = $urandom_range(9, 0) != 0 && fig_flat[r*FIG_W+:FIG_W] != 0;
      end
    for (int a = 0; a < AGES; a++) begin
      int f = int'(fig_flat[$urandom_range(RULES-1, 0)*FIG_W+:FIG_W]);
      age_in[a] = rnd_age(f);
      wit_in[a] = $urandom_range(9, 0) != 0;
    end
    // Figures of AGE_MAX against saturated ages now and then.
    if ($urandom_range(49, 0) == 0) begin
      int r = int'($urandom_range(RULES - 1, 0));
      fig_flat[r*FIG_W+:FIG_W] = '1;
      judge_en[r] = 1;
      for (int a = 0; a < AGES; a++)
      age_in[a] = $urandom_range(1, 0) != 0 ? '1 : FIG_W'(AGE_MAX - 1);
    end
    #1;
    pred = predict();
  endtask

  initial begin
    int unsigned seed;
    rst_n = 0;
    set_kind(0);
    cmd_bank = '0;
    last_act_bank = '0;
    last_rd_bank = '0;
    last_wr_bank = '0;
    ts_now = '0;
    judge_en = '0;
    fig_flat = '0;
    foreach (age_in[a]) age_in[a] = '0;
    foreach (wit_in[a]) wit_in[a] = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    pred.valid = 0;
    checks = 0;
    errors = 0;
    prea_bank_swaps = 0;
    multi_rule = 0;
    foreach (broken_seen[r]) begin
      broken_seen[r] = 0;
      edge_f1[r] = 0;
      edge_f[r] = 0;
      unwitnessed[r] = 0;
    end
    // Figures 2 to 20 judged, then every kind back to back; resets in operation.
    for (int r = 0; r < RULES; r++) begin
      fig_flat[r*FIG_W+:FIG_W] = FIG_W'(2 + $urandom_range(18, 0));
      judge_en[r] = 1;
    end
    repeat (3) cycle(1, 0);
    for (int i = 0; i < 200; i++) cycle(0, i % 10);
    for (int i = 0; i < RANDOM_CYCLES; i++)
    cycle($urandom_range(499, 0) == 0, $urandom_range(3, 0) == 0 ? K_PREA : $urandom_range(9, 0));
    cycle(0, 0);
    cycle(0, 0);
    $display(
        "tb_dcs_rule_compare: %0d checks, %0d mismatches, %0d records with two or more rules, %0d PREA bank swaps",
        checks, errors, multi_rule, prea_bank_swaps);
    for (int r = 0; r < RULES; r++) begin
      $display("tb_dcs_rule_compare: rule %0d broken %0d, at F-1 %0d, at F %0d, unwitnessed %0d",
               r, broken_seen[r], edge_f1[r], edge_f[r], unwitnessed[r]);
      if (broken_seen[r] == 0 || edge_f1[r] == 0 || edge_f[r] == 0 || unwitnessed[r] == 0) begin
        errors++;
        $display("tb_dcs_rule_compare: rule %0d not fully exercised", r);
      end
    end
    if (errors == 0 && checks > 0 && multi_rule > 0 && prea_bank_swaps > 0)
      $display("TEST PASSED: tb_dcs_rule_compare checks=%0d", checks);
    else $display("TEST FAILED: tb_dcs_rule_compare errors=%0d checks=%0d", errors, checks);
    $finish;
  end
endmodule
