// Cover points of the specification's verification plan, sampled from what
// the reference model judged in each cycle. Each point is counted by name
// (printed at the end of a run) and sampled into a covergroup for the
// coverage data file.

// The covergroup's sampled value is reported as unused.
/* verilator lint_off UNUSEDSIGNAL */

typedef enum int {
  CP_OVERDUE,
  CP_EXCESS,
  CP_BANK_OPEN,
  CP_CONFIG,
  CP_OVERDUE_AGAIN,
  CP_EXCESS_AGAIN,
  CP_EXCESS_AND_BANK_OPEN,
  CP_CONFIG_AND_OVERDUE,
  CP_CONFIG_AND_EXCESS,
  CP_LO_NARROWED,
  CP_HI_NARROWED,
  CP_EXACT_BY_NARROWING,
  CP_EXACT_AFTER_DEV_RESET,
  CP_TICK_AND_REFRESH,
  CP_PERIOD_ONE,
  CP_LIMITS_ZERO,
  CP_TRACKED_1X,
  CP_TRACKED_2X,
  CP_TRACKED_4X,
  CP_APPLY_1X_1X,
  CP_APPLY_1X_2X,
  CP_APPLY_1X_4X,
  CP_APPLY_2X_1X,
  CP_APPLY_2X_2X,
  CP_APPLY_2X_4X,
  CP_APPLY_4X_1X,
  CP_APPLY_4X_2X,
  CP_APPLY_4X_4X,
  CP_RESCALE_CLAMP,
  CP_APPLY_IN_DEV_RESET,
  CP_APPLY_NOT_TRACKING,
  CP_BAD_MODE,
  CP_BAD_POSTPONE,
  CP_BAD_PULLIN,
  CP_BAD_INTERVAL,
  CP_VIEW_U_U,
  CP_VIEW_U_C,
  CP_VIEW_U_O,
  CP_VIEW_C_U,
  CP_VIEW_C_C,
  CP_VIEW_C_O,
  CP_VIEW_O_U,
  CP_VIEW_O_C,
  CP_VIEW_O_O,
  CP_REFRESH_UNKNOWN_ONLY,
  CP_CLEAR_WITH_EVENT,
  CP_CLEAR_WITHOUT_EVENT,
  CP_SAT_OVERDUE,
  CP_SAT_EXCESS,
  CP_SAT_BANK_OPEN,
  CP_SAT_CONFIG,
  CP_SAT_REFRESH,
  CP_TS_WRAP,
  CP_LONG_WAIT,
  CP_START_BY_REFRESH,
  CP_START_BY_ACTIVATE,
  CP_START_REFRESH_LIMITS_ZERO,
  CP_START_ACTIVATE_LIMITS_ZERO,
  CP_APPLY_WAITING_TRACKED,
  CP_APPLY_WAITING_NOT_TRACKED,
  CP_START_IN_APPLY,
  CP_BAD_REMAINDER_2X,
  CP_BAD_REMAINDER_4X,
  CP_WORST_SCALED_UP,
  CP_WORST_ROUNDED_UP,
  CP_WORST_SATURATED,
  CP_WORST_NONE_KEPT,
  CP_APPLY_WITH_CLEAR,
  CP_LO_UNKNOWN,
  CP_HI_UNKNOWN,
  CP_TICK_LO_UNKNOWN,
  CP_TICK_HI_UNKNOWN,
  CP_REFRESH_LO_UNKNOWN,
  CP_REFRESH_HI_UNKNOWN,
  CP_APPLY_LO_UNKNOWN,
  CP_APPLY_HI_UNKNOWN,
  CP_TICK_AND_REFRESH_UNKNOWN,
  CP_COUNT
} dra_cover_e;

class dra_coverage;
  longint     hits  [CP_COUNT];
  dra_cover_e point;

  covergroup cg_plan;
    plan: coverpoint point {bins hit[] = {[CP_OVERDUE : CP_TICK_AND_REFRESH_UNKNOWN]};}
  endgroup

  function new();
    foreach (hits[i]) hits[i] = 0;
    cg_plan = new();
  endfunction

  function void hit(dra_cover_e which, bit cond = 1);
    if (!cond) return;
    hits[which]++;
    point = which;
    cg_plan.sample();
  endfunction

  function void sample (dra_step_info_t ni);
    if (!ni.judged) begin
      // A block reset edge: only view transitions.
      sample_view(ni);
      return;
    end
    hit(CP_OVERDUE, ni.raised[RM_OVERDUE]);
    hit(CP_EXCESS, ni.raised[RM_EXCESS]);
    hit(CP_BANK_OPEN, ni.raised[RM_BANK_OPEN]);
    hit(CP_CONFIG, ni.raised[RM_CONFIG]);
    hit(CP_OVERDUE_AGAIN, ni.overdue_again);
    hit(CP_EXCESS_AGAIN, ni.excess_again);
    hit(CP_EXCESS_AND_BANK_OPEN, ni.raised[RM_EXCESS] && ni.raised[RM_BANK_OPEN]);
    hit(CP_CONFIG_AND_OVERDUE, ni.raised[RM_CONFIG] && ni.raised[RM_OVERDUE]);
    hit(CP_CONFIG_AND_EXCESS, ni.raised[RM_CONFIG] && ni.raised[RM_EXCESS]);
    hit(CP_LO_NARROWED, ni.lo_narrowed);
    hit(CP_HI_NARROWED, ni.hi_narrowed);
    hit(CP_EXACT_BY_NARROWING, ni.exact_by_narrowing);
    hit(CP_EXACT_AFTER_DEV_RESET, ni.exact_after_dev_reset);
    hit(CP_TICK_AND_REFRESH, ni.tick && ni.kind == RM_K_REFRESH);
    hit(CP_PERIOD_ONE, ni.tracking && ni.period == 1);
    hit(CP_LIMITS_ZERO, ni.limits_zero);
    hit(CP_TRACKED_1X, ni.tracking && ni.old_mode == 0);
    hit(CP_TRACKED_2X, ni.tracking && ni.old_mode == 1);
    hit(CP_TRACKED_4X, ni.tracking && ni.old_mode == 2);
    if (ni.apply_valid && ni.old_mode >= 0)
      hit(dra_cover_e'(int'(CP_APPLY_1X_1X) + 3 * ni.old_mode + ni.new_mode));
    hit(CP_RESCALE_CLAMP, ni.rescale_clamped);
    hit(CP_APPLY_IN_DEV_RESET, ni.apply && ni.dev_reset);
    hit(CP_APPLY_NOT_TRACKING, ni.apply && !ni.tracking);
    hit(CP_BAD_MODE, (ni.bad_reasons & RM_BAD_MODE) != 0);
    hit(CP_BAD_POSTPONE, (ni.bad_reasons & RM_BAD_POSTPONE) != 0);
    hit(CP_BAD_PULLIN, (ni.bad_reasons & RM_BAD_PULLIN) != 0);
    hit(CP_BAD_INTERVAL, (ni.bad_reasons & RM_BAD_INTERVAL) != 0);
    sample_view(ni);
    hit(CP_REFRESH_UNKNOWN_ONLY, ni.ref_unknown_only);
    hit(CP_CLEAR_WITH_EVENT,
        ni.clear && (ni.raised[0] || ni.raised[1] || ni.raised[2] ||
                                          ni.raised[3] || ni.kind == RM_K_REFRESH));
    hit(CP_CLEAR_WITHOUT_EVENT,
        ni.clear && !(ni.raised[0] || ni.raised[1] || ni.raised[2] ||
                                              ni.raised[3] || ni.kind == RM_K_REFRESH));
    hit(CP_SAT_OVERDUE, ni.saturated[0]);
    hit(CP_SAT_EXCESS, ni.saturated[1]);
    hit(CP_SAT_BANK_OPEN, ni.saturated[2]);
    hit(CP_SAT_CONFIG, ni.saturated[3]);
    hit(CP_SAT_REFRESH, ni.saturated[4]);
    hit(CP_TS_WRAP, ni.ts_wrapped);
    hit(CP_LONG_WAIT, ni.long_wait);
    hit(CP_START_BY_REFRESH, ni.start && ni.kind == RM_K_REFRESH);
    hit(CP_START_BY_ACTIVATE, ni.start && ni.kind == RM_K_ACTIVATE);
    hit(CP_START_REFRESH_LIMITS_ZERO, ni.start && ni.kind == RM_K_REFRESH && ni.limits_zero);
    hit(CP_START_ACTIVATE_LIMITS_ZERO, ni.start && ni.kind == RM_K_ACTIVATE && ni.limits_zero);
    hit(CP_APPLY_WAITING_TRACKED, ni.apply_waiting && ni.tracking);
    hit(CP_APPLY_WAITING_NOT_TRACKED, ni.apply_waiting && !ni.tracking);
    hit(CP_START_IN_APPLY, ni.start && ni.apply);
    hit(CP_BAD_REMAINDER_2X, (ni.bad_reasons & RM_BAD_REMAINDER) != 0 && ni.bad_mode == 1);
    hit(CP_BAD_REMAINDER_4X, (ni.bad_reasons & RM_BAD_REMAINDER) != 0 && ni.bad_mode == 2);
    hit(CP_WORST_SCALED_UP, ni.worst_scaled_up);
    hit(CP_WORST_ROUNDED_UP, ni.worst_rounded_up);
    hit(CP_WORST_SATURATED, ni.worst_saturated);
    hit(CP_WORST_NONE_KEPT, ni.apply && ni.worst_before_apply == RM_DEBT_NONE);
    hit(CP_APPLY_WITH_CLEAR, ni.apply && ni.clear);
    // A bound unknown after a report, a tick and a REFRESH judged with it
    // unknown (the other class not judged), and an apply that makes it known.
    hit(CP_LO_UNKNOWN, ni.lo_unknown);
    hit(CP_HI_UNKNOWN, ni.hi_unknown);
    hit(CP_TICK_LO_UNKNOWN, ni.lo_unknown && ni.tick && ni.kind != RM_K_REFRESH);
    hit(CP_TICK_HI_UNKNOWN, ni.hi_unknown && ni.tick && ni.kind != RM_K_REFRESH);
    hit(CP_REFRESH_LO_UNKNOWN, ni.lo_unknown && !ni.tick && ni.kind == RM_K_REFRESH);
    hit(CP_REFRESH_HI_UNKNOWN, ni.hi_unknown && !ni.tick && ni.kind == RM_K_REFRESH);
    hit(CP_APPLY_LO_UNKNOWN, ni.apply_lo_unknown);
    hit(CP_APPLY_HI_UNKNOWN, ni.apply_hi_unknown);
    hit(CP_TICK_AND_REFRESH_UNKNOWN,
        (ni.lo_unknown || ni.hi_unknown) && ni.tick && ni.kind == RM_K_REFRESH);
  endfunction

  // A change of a bank's state, or a state kept, counted once per cycle.
  function void sample_view(dra_step_info_t ni);
    for (int from = 0; from < 3; from ++)
    for (int to = 0; to < 3; to++)
    hit(dra_cover_e'(int'(CP_VIEW_U_U) + 3 * from + to), ni.view_trans[from][to] != 0);
  endfunction

  function string missed();
    string names = "";
    for (int i = 0; i < CP_COUNT; i++) begin
      dra_cover_e p = dra_cover_e'(i);
      if (hits[i] == 0) names = {names, " ", p.name()};
    end
    return names;
  endfunction

  function void print_summary();
    string line = "";
    for (int i = 0; i < CP_COUNT; i++) begin
      dra_cover_e p = dra_cover_e'(i);
      if (hits[i] != 0) line = {line, $sformatf(" %s=%0d", p.name(), hits[i])};
    end
    $display("cover points hit:%s", line);
    $display("cover points not hit in this run:%s", missed());
  endfunction
endclass

/* verilator lint_on UNUSEDSIGNAL */
