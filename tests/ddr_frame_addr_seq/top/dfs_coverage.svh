// Cover points of the specification's verification plan, sampled from the
// pins and the model's decision at every edge; hit counts are printed at the
// end of each test and collected as user coverage.

// The covergroup's sampled member is reported as unused.
/* verilator lint_off UNUSEDSIGNAL */
class dfs_coverage;
  localparam int P_CLASS = 0;  // 0..5: every class raised
  localparam int P_JUMP_BURST = 6;
  localparam int P_CONFIG_WITH_TXN = 7;
  localparam int P_CHECK = 8;  // 8..12: C1..C5
  localparam int P_ANCHOR_COMPLETE = 13;
  localparam int P_ABANDONED_NO_ANCHOR = 14;
  localparam int P_LOST_AT_EXPECT = 15;
  localparam int P_LOST_ELSEWHERE = 16;
  localparam int P_WRAP_BY_ABANDONED = 17;
  localparam int P_DROP_KNOWN = 18;
  localparam int P_CROSS_MAP0 = 19;
  localparam int P_CROSS_MAP1 = 20;
  localparam int P_BACK_TO_BACK = 21;
  localparam int P_VALID_NOT_READY = 22;
  localparam int P_CLEAR_WITH_ERROR = 23;
  localparam int P_APPLY_BACK_TO_BACK = 24;
  localparam int P_RESET_IN_OPERATION = 25;
  localparam int P_RESTART_OVERRIDE = 26;
  localparam int P_UNFRAMED_AT_EXPECT = 27;
  localparam int P_UNFRAMED_ELSEWHERE = 28;
  localparam int P_WRAP = 29;  // 29..29+STREAMS-1: a wrap on every stream
  localparam int POINTS = P_WRAP + TB_STREAMS;

  longint hits        [POINTS];
  int     point;
  bit     prev_apply;
  bit     prev_rst_n;
  bit     was_applied;
  int     prev_claim;

  covergroup cg_plan;
    plan: coverpoint point {bins hit[] = {[0 : POINTS - 1]};}
  endgroup

  function new();
    foreach (hits[i]) hits[i] = 0;
    prev_apply = 0;
    prev_rst_n = 0;
    was_applied = 0;
    prev_claim = -1;
    cg_plan = new();
  endfunction

  function void hit(int p);
    hits[p]++;
    point = p;
    cg_plan.sample();
  endfunction

  // p: pins of the cycle; d: the model's decision at the edge ending it;
  // applied: cfg_applied shown in the cycle.
  function void sample (dfs_pins_t p, dfs_decision_t d, logic applied);
    int claim = d.claim_stream;
    for (int k = 0; k < TB_CLASSES; k++) if (d.raised[k]) hit(P_CLASS + k);
    if (d.raised[TB_C_JUMP] && d.raised[TB_C_BURST]) hit(P_JUMP_BURST);
    if (d.raised[TB_C_CONFIG] && (d.raised[TB_C_JUMP] || d.raised[TB_C_SHORT] ||
                                  d.raised[TB_C_LOST] || d.raised[TB_C_BURST]))
      hit(P_CONFIG_WITH_TXN);
    for (int c = 0; c < 5; c++) if (d.check_fail[c]) hit(P_CHECK + c);
    if (d.anchor) hit(P_ANCHOR_COMPLETE);
    if (d.abandoned_no_anchor) hit(P_ABANDONED_NO_ANCHOR);
    if (d.lost_at_expect) hit(P_LOST_AT_EXPECT);
    if (d.lost_elsewhere) hit(P_LOST_ELSEWHERE);
    if (d.wrap_by_abandoned) hit(P_WRAP_BY_ABANDONED);
    if (d.drop_known) hit(P_DROP_KNOWN);
    if (claim >= 0 && d.col_cross) hit(d.map ? P_CROSS_MAP1 : P_CROSS_MAP0);
    if (claim >= 0 && claim == prev_claim) hit(P_BACK_TO_BACK);
    if (p.valid === 1'b1 && p.ready === 1'b0 && p.rst_n === 1'b1) hit(P_VALID_NOT_READY);
    if (d.clear_with_event) hit(P_CLEAR_WITH_ERROR);
    if (p.cfg_apply === 1'b1 && prev_apply && p.rst_n === 1'b1) hit(P_APPLY_BACK_TO_BACK);
    if (p.rst_n === 1'b0 && prev_rst_n && was_applied) hit(P_RESET_IN_OPERATION);
    if (d.restart_overrode) hit(P_RESTART_OVERRIDE);
    // An unframed transfer counts only where its own verdict raised nothing.
    if (!(d.raised[TB_C_JUMP] || d.raised[TB_C_SHORT] || d.raised[TB_C_LOST] ||
          d.raised[TB_C_BURST])) begin
      if (d.unframed_at_expect) hit(P_UNFRAMED_AT_EXPECT);
      if (d.unframed_elsewhere) hit(P_UNFRAMED_ELSEWHERE);
    end
    if (d.wrapped && claim >= 0) hit(P_WRAP + claim);
    prev_claim  = claim;
    prev_apply  = p.cfg_apply === 1'b1 && p.rst_n === 1'b1;
    prev_rst_n  = p.rst_n === 1'b1;
    was_applied = applied === 1'b1;
  endfunction

  function string point_name(int p);
    string names[P_WRAP] = '{
        "CONFIG raised",
        "JUMP raised",
        "SHORT_FRAME raised",
        "LOST raised",
        "BURST raised",
        "UNPLACED raised",
        "JUMP with BURST",
        "CONFIG with a transfer class",
        "C1 failed",
        "C2 failed",
        "C3 failed",
        "C4 failed",
        "C5 failed",
        "anchor on a complete transfer",
        "abandoned transfer not anchoring",
        "LOST at the expected address",
        "LOST elsewhere",
        "wrap by an abandoned transfer",
        "UNPLACED dropping a known position",
        "burst past the last column, row-bank-column",
        "burst past the last column, bank-row-column",
        "transfers in consecutive cycles on one stream",
        "valid high with ready low",
        "clear_sticky with an error",
        "applies in consecutive cycles",
        "reset in operation",
        "restart overriding a judged transfer",
        "unframed at the expected address, no class",
        "unframed elsewhere or unknown, no class"
    };
    if (p >= P_WRAP) return $sformatf("wrap on stream %0d", p - P_WRAP);
    return names[p];
  endfunction

  function void print_summary();
    string missed = "";
    int    n_missed = 0;
    for (int p = 0; p < POINTS; p++)
    if (hits[p] == 0) begin
      n_missed++;
      missed = {missed, " [", point_name(p), "]"};
    end
    $display("cover points: %0d of %0d hit", POINTS - n_missed, POINTS);
    for (int p = 0; p < POINTS; p++) $display("  cover %-46s %0d", point_name(p), hits[p]);
    if (n_missed != 0) $display("cover points not hit in this run:%s", missed);
  endfunction
endclass
