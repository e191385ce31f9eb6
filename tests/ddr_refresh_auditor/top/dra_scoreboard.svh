// Scoreboard of the top-level bench: samples every pin at each rising edge,
// steps the reference model, and compares every output of the design with the
// model's prediction in every cycle, counting checks per output group.

// Output groups, each counted on its own.
localparam int SB_DEBT = 0;
localparam int SB_WORST = 1;
localparam int SB_REFRESHES = 2;
localparam int SB_CONFIG = 3;
localparam int SB_VIEW = 4;
localparam int SB_PULSE = 5;
localparam int SB_STICKY = 6;
localparam int SB_COUNTERS = 7;
localparam int SB_FIRST = 8;
localparam int SB_GROUPS = 9;

typedef class dra_coverage;

class dra_scoreboard;
  localparam int MAX_PRINTED = 20;
  localparam longint HISTORY = 50000;

  dra_vif_t     vif;
  dra_ref_model model;
  dra_coverage  cov;
  longint       cycle;  // edges sampled; cycle c ends at edge c
  int unsigned  n_errors;
  int unsigned  n_printed;
  longint       n_group_checks                                  [SB_GROUPS];
  // Compared cycles in which the expected value was not the idle one.
  longint       n_group_events                                  [SB_GROUPS];
  dra_out_t     pred;
  bit           pred_ok;
  // Outputs as sampled at each edge, and the inputs of that edge.
  dra_out_t     shown[longint];
  dra_in_t      pins_at[longint];
  longint       first_compared;
  bit           trace;  // +dra_trace: one line per cycle

  function new(dra_vif_t vif_h);
    vif = vif_h;
    model = new();
    cov = null;
    cycle = 0;
    n_errors = 0;
    n_printed = 0;
    foreach (n_group_checks[g]) begin
      n_group_checks[g] = 0;
      n_group_events[g] = 0;
    end
    pred_ok = 0;
    first_compared = -1;
    trace = $test$plusargs("dra_trace");
  endfunction

  function dra_in_t sample_inputs();
    dra_in_t pins;
    pins.rst_n = vif.rst_n;
    pins.reset_n = vif.s_ddr_reset_n;
    pins.cs_n = vif.s_ddr_cs_n;
    pins.ras_n = vif.s_ddr_ras_n;
    pins.cas_n = vif.s_ddr_cas_n;
    pins.we_n = vif.s_ddr_we_n;
    pins.ba = vif.s_ddr_ba;
    pins.addr = vif.s_ddr_addr;
    pins.cfg_apply = vif.cfg_apply;
    pins.cfg_interval = vif.cfg_interval;
    pins.cfg_fgr_mode = vif.cfg_fgr_mode;
    pins.cfg_postpone_limit = vif.cfg_postpone_limit;
    pins.cfg_pullin_limit = vif.cfg_pullin_limit;
    pins.clear_sticky = vif.clear_sticky;
    return pins;
  endfunction

  function dra_out_t sample_outputs();
    dra_out_t o;
    o.debt_valid = vif.debt_valid;
    o.debt_lo = vif.debt_lo;
    o.debt_hi = vif.debt_hi;
    o.debt_exact = vif.debt_exact;
    o.debt_waiting = vif.debt_waiting;
    o.worst_debt = vif.worst_debt;
    o.refresh_count = vif.refresh_count;
    o.cfg_applied = vif.cfg_applied;
    o.cfg_bad = vif.cfg_bad;
    o.bank_open = vif.bank_open;
    o.bank_unknown = vif.bank_unknown;
    o.err_pulse = vif.err_pulse;
    o.err_sticky = vif.err_sticky;
    o.overdue_count = vif.overdue_count;
    o.excess_count = vif.excess_count;
    o.bank_open_count = vif.bank_open_count;
    o.config_count = vif.config_count;
    o.first_err_valid = vif.first_err_valid;
    o.first_err_class = vif.first_err_class;
    o.first_err_bank = vif.first_err_bank;
    o.first_err_lo = vif.first_err_lo;
    o.first_err_hi = vif.first_err_hi;
    o.first_err_ts = vif.first_err_ts;
    return o;
  endfunction

  task run();
    forever begin
      dra_in_t  pins;
      dra_out_t o;
      @(posedge vif.clk);
      // At the edge, before the design's registers update: the outputs of the
      // cycle that ends here and the inputs the design samples now.
      pins = sample_inputs();
      o = sample_outputs();
      cycle++;
      shown[cycle]   = o;
      pins_at[cycle] = pins;
      if (shown.exists(cycle - HISTORY)) begin
        shown.delete(cycle - HISTORY);
        pins_at.delete(cycle - HISTORY);
      end
      if (pred_ok) begin
        if (first_compared < 0) first_compared = cycle;
        compare(o, pred);
      end
      if (trace)
        $display(
            "[%0d] pins rst_n %b reset_n %b cs/ras/cas/we %b%b%b%b ba %0d a10 %b apply %b clear %b | out valid %b lo %0d hi %0d pulse %b view o%h u%h",
            cycle,
            pins.rst_n,
            pins.reset_n,
            pins.cs_n,
            pins.ras_n,
            pins.cas_n,
            pins.we_n,
            pins.ba,
            pins.addr[10],
            pins.cfg_apply,
            pins.clear_sticky,
            o.debt_valid,
            $signed(
                o.debt_lo
            ),
            $signed(
                o.debt_hi
            ),
            o.err_pulse,
            o.bank_open,
            o.bank_unknown
        );
      model.step(pins);
      while (model.model_errors.size() > 0)
      error({"reference model: ", model.model_errors.pop_front()});
      if (model.synced && cov != null) cov.sample(model.info);
      pred_ok = model.synced;
      pred = model.out;
    end
  endtask

  function void error(string msg);
    n_errors++;
    if (n_printed < MAX_PRINTED) begin
      n_printed++;
      $display("[%0d] MISMATCH %s", cycle, msg);
      if (n_printed == MAX_PRINTED) $display("[%0d] (further mismatches are counted only)", cycle);
    end
  endfunction

  function void check(int group, string field, logic [63:0] expected, logic [63:0] got);
    n_group_checks[group%SB_GROUPS]++;
    if (got !== expected)
      error($sformatf("field %s: expected 0x%0h got 0x%0h", field, expected, got));
  endfunction

  function void compare(dra_out_t o, dra_out_t e);
    check(SB_DEBT, "debt_valid", 64'(e.debt_valid), 64'(o.debt_valid));
    check(SB_DEBT, "debt_lo", 64'(e.debt_lo), 64'(o.debt_lo));
    check(SB_DEBT, "debt_hi", 64'(e.debt_hi), 64'(o.debt_hi));
    check(SB_DEBT, "debt_exact", 64'(e.debt_exact), 64'(o.debt_exact));
    check(SB_DEBT, "debt_waiting", 64'(e.debt_waiting), 64'(o.debt_waiting));
    if (e.debt_valid) n_group_events[SB_DEBT]++;
    check(SB_WORST, "worst_debt", 64'(e.worst_debt), 64'(o.worst_debt));
    if (int'($signed(e.worst_debt)) != RM_DEBT_NONE) n_group_events[SB_WORST]++;
    check(SB_REFRESHES, "refresh_count", 64'(e.refresh_count), 64'(o.refresh_count));
    if (e.refresh_count != 0) n_group_events[SB_REFRESHES]++;
    check(SB_CONFIG, "cfg_applied", 64'(e.cfg_applied), 64'(o.cfg_applied));
    check(SB_CONFIG, "cfg_bad", 64'(e.cfg_bad), 64'(o.cfg_bad));
    if (e.cfg_applied) n_group_events[SB_CONFIG]++;
    check(SB_VIEW, "bank_open", 64'(e.bank_open), 64'(o.bank_open));
    check(SB_VIEW, "bank_unknown", 64'(e.bank_unknown), 64'(o.bank_unknown));
    if (e.bank_unknown != '1) n_group_events[SB_VIEW]++;
    check(SB_PULSE, "err_pulse", 64'(e.err_pulse), 64'(o.err_pulse));
    if (e.err_pulse != 0) n_group_events[SB_PULSE]++;
    check(SB_STICKY, "err_sticky", 64'(e.err_sticky), 64'(o.err_sticky));
    if (e.err_sticky != 0) n_group_events[SB_STICKY]++;
    check(SB_COUNTERS, "overdue_count", 64'(e.overdue_count), 64'(o.overdue_count));
    check(SB_COUNTERS, "excess_count", 64'(e.excess_count), 64'(o.excess_count));
    check(SB_COUNTERS, "bank_open_count", 64'(e.bank_open_count), 64'(o.bank_open_count));
    check(SB_COUNTERS, "config_count", 64'(e.config_count), 64'(o.config_count));
    if (e.overdue_count != 0 || e.excess_count != 0 || e.bank_open_count != 0 ||
        e.config_count != 0)
      n_group_events[SB_COUNTERS]++;
    check(SB_FIRST, "first_err_valid", 64'(e.first_err_valid), 64'(o.first_err_valid));
    check(SB_FIRST, "first_err_class", 64'(e.first_err_class), 64'(o.first_err_class));
    check(SB_FIRST, "first_err_bank", 64'(e.first_err_bank), 64'(o.first_err_bank));
    check(SB_FIRST, "first_err_lo", 64'(e.first_err_lo), 64'(o.first_err_lo));
    check(SB_FIRST, "first_err_hi", 64'(e.first_err_hi), 64'(o.first_err_hi));
    check(SB_FIRST, "first_err_ts", 64'(e.first_err_ts), 64'(o.first_err_ts));
    if (e.first_err_valid) n_group_events[SB_FIRST]++;
  endfunction

  static function string group_name(int group);
    case (group)
      SB_DEBT: return "debt";
      SB_WORST: return "worst_debt";
      SB_REFRESHES: return "refresh_count";
      SB_CONFIG: return "config";
      SB_VIEW: return "bank_view";
      SB_PULSE: return "err_pulse";
      SB_STICKY: return "err_sticky";
      SB_COUNTERS: return "class_counters";
      default: return "first_error";
    endcase
  endfunction

  function int unsigned errors();
    return n_errors;
  endfunction

  function longint checks();
    longint total = 0;
    foreach (n_group_checks[g]) total += n_group_checks[g];
    return total;
  endfunction

  // Groups that were never compared, as a list of names ("" if none).
  function string unchecked_groups();
    string names = "";
    foreach (n_group_checks[g]) if (n_group_checks[g] == 0) names = {names, " ", group_name(g)};
    return names;
  endfunction

  function string uneventful_groups();
    string names = "";
    foreach (n_group_events[g]) if (n_group_events[g] == 0) names = {names, " ", group_name(g)};
    return names;
  endfunction

  function void print_summary();
    $display("dra_scoreboard: cycles=%0d compared from cycle %0d, checks=%0d mismatches=%0d",
             cycle, first_compared, checks(), n_errors);
    foreach (n_group_checks[g])
    $display(
        "dra_scoreboard: group %-14s checks=%0d eventful cycles=%0d",
        group_name(
            g
        ),
        n_group_checks[g],
        n_group_events[g]
    );
  endfunction
endclass
