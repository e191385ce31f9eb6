// Cover points of the specification's verification plan, sampled from the
// reference model after each edge: a covergroup for the coverage data file
// and a hit count per named point, printed at the end of every test.

// The covergroups read these fields; the lint does not see their sampling.
/* verilator lint_off UNUSEDSIGNAL */

class dcs_coverage;
  int unsigned hits[string];
  int          cp_kind;
  int          cp_rule;
  int          cp_event;  // 0: F-1 judged, 1: F judged, 2: not witnessed, 3: pulse

  covergroup cg_s2;
    coverpoint cp_kind {bins kind[] = {[0 : 9]};}
  endgroup

  covergroup cg_rule;
    coverpoint cp_rule {bins rule[] = {[0 : 15]};}
    coverpoint cp_event {bins ev[] = {[0 : 3]};}
    rule_x_event: cross cp_rule, cp_event;
  endgroup

  function new();
    cg_s2   = new();
    cg_rule = new();
    for (int r = 0; r < TB_RULES; r++) begin
      hits[$sformatf("%s at F-1 judged", dcs_rule_name(r))] = 0;
      hits[$sformatf("%s at F judged", dcs_rule_name(r))] = 0;
      hits[$sformatf("%s pair not witnessed", dcs_rule_name(r))] = 0;
    end
    for (int c = 0; c < TB_CLASSES; c++) hits[$sformatf("%s pulse", dcs_rule_name(c))] = 0;
    for (int kd = 0; kd < 10; kd++) hits[$sformatf("kind %0d in S2", kd)] = 0;
    hits["record with two or more rules"] = 0;
    hits["saturated age judged against AGE_MAX"] = 0;
    hits["FIFO full"] = 0;
    hits["transfer and push at one edge"] = 0;
    hits["transfer and push at one edge while full"] = 0;
    hits["m_viol_valid held with ready low"] = 0;
    hits["clear in the cycle of an event"] = 0;
    hits["cfg_err"] = 0;
  endfunction

  function void hit(string name);
    if (!hits.exists(name)) hits[name] = 0;
    hits[name]++;
  endfunction

  function void rule_event(int rule, int ev, string name);
    cp_rule  = rule;
    cp_event = ev;
    cg_rule.sample();
    hit($sformatf("%s %s", dcs_rule_name(rule), name));
  endfunction

  // After each model step: `pins` are the inputs of the edge just stepped.
  function void sample (dcs_ref_model m, dcs_in_t pins);
    if (!m.synced || m.ev_reset) return;
    if (m.ev_s1_valid) begin
      dcs_s2_t s = m.ev_s1;
      for (int r = 0; r < TB_RULES; r++) begin
        if (s.to_cmd[r] && !s.observed[r]) rule_event(r, 2, "pair not witnessed");
        if (s.observed[r] && s.judged[r] && s.spacing[r] == int'(m.figure[r]) - 1)
          rule_event(r, 0, "at F-1 judged");
        if (s.observed[r] && s.judged[r] && s.spacing[r] == int'(m.figure[r]))
          rule_event(r, 1, "at F judged");
        if (s.observed[r] && s.judged[r] && s.spacing[r] == TB_AGE_MAX && m.figure[r] == TB_AGE_MAX)
          hit("saturated age judged against AGE_MAX");
      end
      if ($countones(s.broken) >= 2) hit("record with two or more rules");
    end
    cp_kind = m.ev_s2.kind;
    cg_s2.sample();
    hit($sformatf("kind %0d in S2", m.ev_s2.kind));
    for (int c = 0; c < TB_CLASSES; c++) if (m.pulse[c]) rule_event(c, 3, "pulse");
    if (m.fifo.size() == TB_VIOL_DEPTH) hit("FIFO full");
    if (m.ev_transfer && m.ev_push) hit("transfer and push at one edge");
    if (m.ev_transfer && m.ev_push && m.ev_full_before)
      hit("transfer and push at one edge while full");
    if (m.ev_full_before && !m.ev_transfer && pins.m_viol_ready !== 1'b1)
      hit("m_viol_valid held with ready low");
    else if (m.fifo.size() > 0 && !m.ev_transfer && pins.m_viol_ready !== 1'b1)
      hit("m_viol_valid held with ready low");
    if (m.ev_clear_with_event) hit("clear in the cycle of an event");
    if (m.cfg_err_r != 0) hit("cfg_err");
  endfunction

  function int unsigned count(string name);
    return hits.exists(name) ? hits[name] : 0;
  endfunction

  function void print();
    int unsigned covered = 0;
    string missed = "";
    foreach (hits[n]) begin
      if (hits[n] > 0) covered++;
      else missed = {missed, " [", n, "]"};
    end
    $display("cover: %0d of %0d points hit", covered, hits.size());
    if (missed != "") $display("cover: not hit in this run:%s", missed);
  endfunction
endclass
/* verilator lint_on UNUSEDSIGNAL */
