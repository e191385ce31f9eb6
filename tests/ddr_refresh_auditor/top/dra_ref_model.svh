// Reference model of ddr_refresh_auditor, written from the block specification
// alone: from the pins sampled at each clock edge it predicts every output for
// the following cycle. The debt is a set of hypotheses, one per value the
// auditor-timer debt may have; the bounds are its least and greatest member,
// or the marker of an unknown bound where the set has no end on that side.

// The hypothesis set and the model share this file, and the model's members are
// read through handles, which the lint's used-signal analysis does not follow.
/* verilator lint_off DECLFILENAME */
/* verilator lint_off UNUSEDSIGNAL */

typedef virtual dra_tb_if #(
    .BANKS(TB_BANKS),
    .ROW_W(TB_ROW_W),
    .INTERVAL_W(TB_INTERVAL_W),
    .DEBT_W(TB_DEBT_W),
    .TS_W(TB_TS_W),
    .CNT_W(TB_CNT_W)
) dra_vif_t;

// Error classes, command kinds and bank-view states as in the specification's
// encodings table.
localparam int RM_OVERDUE = 0;
localparam int RM_EXCESS = 1;
localparam int RM_BANK_OPEN = 2;
localparam int RM_CONFIG = 3;

localparam int RM_K_DESELECT = 0;
localparam int RM_K_NOP = 1;
localparam int RM_K_ACTIVATE = 2;
localparam int RM_K_READ = 3;
localparam int RM_K_WRITE = 4;
localparam int RM_K_PRECHARGE = 5;
localparam int RM_K_PRECHARGE_ALL = 6;
localparam int RM_K_REFRESH = 7;
localparam int RM_K_MODE_WRITE = 8;
localparam int RM_K_RESERVED = 9;

localparam int RM_UNKNOWN = 0;
localparam int RM_CLOSED = 1;
localparam int RM_OPEN = 2;

// Invalid-setting reasons, one bit each.
localparam int RM_BAD_MODE = 1;
localparam int RM_BAD_POSTPONE = 2;
localparam int RM_BAD_PULLIN = 4;
localparam int RM_BAD_INTERVAL = 8;
localparam int RM_BAD_REMAINDER = 16;

// The range of a debt value: the largest limit 8 times the largest factor 4.
localparam int RM_DEBT_MIN = -33;
localparam int RM_DEBT_MAX = 34;

localparam int RM_DEBT_NONE = -(1 << (TB_DEBT_W - 1));
// The markers of an unknown bound ("After a report"): the two ends of the
// DEBT_W range; the least one is also the worst debt's NONE.
localparam int RM_LO_UNKNOWN = -(1 << (TB_DEBT_W - 1));
localparam int RM_HI_UNKNOWN = (1 << (TB_DEBT_W - 1)) - 1;
localparam longint RM_CNT_MAX = (longint'(1) << TB_CNT_W) - 1;
localparam longint RM_TS_MOD = longint'(1) << TB_TS_W;

// Every input as sampled at one edge.
typedef struct {
  logic                     rst_n;
  logic                     reset_n;
  logic                     cs_n;
  logic                     ras_n;
  logic                     cas_n;
  logic                     we_n;
  logic [TB_BA_W-1:0]       ba;
  logic [TB_ROW_W-1:0]      addr;
  logic                     cfg_apply;
  logic [TB_INTERVAL_W-1:0] cfg_interval;
  logic [1:0]               cfg_fgr_mode;
  logic [3:0]               cfg_postpone_limit;
  logic [3:0]               cfg_pullin_limit;
  logic                     clear_sticky;
} dra_in_t;

// Every output in one cycle.
typedef struct {
  logic                 debt_valid;
  logic [TB_DEBT_W-1:0] debt_lo;
  logic [TB_DEBT_W-1:0] debt_hi;
  logic                 debt_exact;
  logic                 debt_waiting;
  logic [TB_DEBT_W-1:0] worst_debt;
  logic [TB_CNT_W-1:0]  refresh_count;
  logic                 cfg_applied;
  logic                 cfg_bad;
  logic [TB_BANKS-1:0]  bank_open;
  logic [TB_BANKS-1:0]  bank_unknown;
  logic [3:0]           err_pulse;
  logic [3:0]           err_sticky;
  logic [TB_CNT_W-1:0]  overdue_count;
  logic [TB_CNT_W-1:0]  excess_count;
  logic [TB_CNT_W-1:0]  bank_open_count;
  logic [TB_CNT_W-1:0]  config_count;
  logic                 first_err_valid;
  logic [1:0]           first_err_class;
  logic [TB_BA_W-1:0]   first_err_bank;
  logic [TB_DEBT_W-1:0] first_err_lo;
  logic [TB_DEBT_W-1:0] first_err_hi;
  logic [TB_TS_W-1:0]   first_err_ts;
} dra_out_t;

// What the model saw in the S1 cycle it evaluated last: coverage and tests.
typedef struct {
  bit judged;
  bit dev_reset;
  int kind;
  bit tracking;
  bit tick;
  int lo_raw;
  int hi_raw;
  bit raised[4];
  bit lo_narrowed;
  bit hi_narrowed;
  bit exact_by_narrowing;
  bit exact_after_dev_reset;
  bit overdue_again;
  bit excess_again;
  bit apply;
  bit apply_valid;
  int bad_reasons;
  int old_mode;
  int new_mode;
  bit rescale_clamped;
  int period;
  bit limits_zero;
  int view_trans[3][3];
  bit ref_unknown_only;
  bit clear;
  bit any_event;
  bit saturated[5];
  bit ts_wrapped;
  bit start;
  bit long_wait;
  bit apply_waiting;
  int worst_before_apply;
  int bad_mode;
  bit worst_scaled_up;
  bit worst_rounded_up;
  bit worst_saturated;
  bit lo_unknown;  // in force during the cycle
  bit hi_unknown;
  bit apply_lo_unknown;  // an apply took an unknown bound to the new limit
  bit apply_hi_unknown;
} dra_step_info_t;

// The debt as a set of hypotheses (distinct values of the debt counted on the
// auditor's timer), and the least and greatest of them. After a report the
// set has no end on the side of the limit that was not crossed: every value
// below its least member, or above its greatest, is a hypothesis too.
class dra_debt_set;
  int members[$];
  bit unbounded_below;  // no least debt known
  bit unbounded_above;  // no greatest debt known

  function void set_one(int value);
    members.delete();
    members.push_back(value);
    unbounded_below = 0;
    unbounded_above = 0;
  endfunction

  function void set_range(int low, int high);
    members.delete();
    for (int v = low; v <= high; v++) members.push_back(v);
    unbounded_below = 0;
    unbounded_above = 0;
  endfunction

  // Both bounds known and equal.
  function bit exact();
    return !unbounded_below && !unbounded_above && least() == greatest();
  endfunction

  function void add(int value);
    foreach (members[i]) if (members[i] == value) return;
    members.push_back(value);
  endfunction

  // The least debt, or the marker when there is none.
  function int least();
    int m = members[0];
    if (unbounded_below) return RM_LO_UNKNOWN;
    foreach (members[i]) if (members[i] < m) m = members[i];
    return m;
  endfunction

  // The greatest debt, or the marker when there is none.
  function int greatest();
    int m = members[0];
    if (unbounded_above) return RM_HI_UNKNOWN;
    foreach (members[i]) if (members[i] > m) m = members[i];
    return m;
  endfunction

  // Endless below, the set always holds a value at or under any limit.
  function bit all_above(int limit);
    if (unbounded_below) return 0;
    foreach (members[i]) if (members[i] <= limit) return 0;
    return 1;
  endfunction

  function bit all_below(int limit);
    if (unbounded_above) return 0;
    foreach (members[i]) if (members[i] >= limit) return 0;
    return 1;
  endfunction
endclass

class dra_ref_model;
  // S0: the pins of the last edge, decoded in the next cycle.
  dra_in_t        s0;
  bit             s0_seen;
  bit             synced;  // a block reset has been seen: the design's state is known
  string          model_errors                                                        [$];

  // Configuration in force.
  bit             applied;
  bit             tracking;
  bit             bad;
  int             shift;
  int             period;  // T
  int             lim_hi;  // P + 1
  int             lim_lo;  // -I
  int             timer;
  bit             waiting;  // a device reset seen, no REFRESH or ACTIVATE since
  longint         wait_cycles;
  dra_debt_set    debt;
  int             view[int];  // bank -> RM_UNKNOWN / RM_CLOSED / RM_OPEN

  // Status.
  bit             pulse                                                               [4];
  bit             sticky                                                              [4];
  longint         count                                                               [4];
  longint         refreshes;
  int             worst;
  bit             fe_valid;
  int             fe_class;
  int             fe_bank;
  int             fe_lo;
  int             fe_hi;
  longint         fe_ts;
  longint         ts;

  dra_out_t       out;
  dra_step_info_t info;
  bit             prev_overdue_tick;  // the last tick raised OVERDUE
  bit             prev_excess_ref;  // the last REFRESH raised EXCESS

  function new();
    debt = new();
    s0_seen = 0;
    synced = 0;
    block_reset();
  endfunction

  static function int floor_div(int value, int divisor);
    int q = value / divisor;
    if (value % divisor != 0 && value < 0) q--;
    return q;
  endfunction

  static function int ceil_div(int value, int divisor);
    return -floor_div(-value, divisor);
  endfunction

  static function int clamp(int value, int low, int high);
    if (value < low) return low;
    if (value > high) return high;
    return value;
  endfunction

  // The project's truth table on the S0 pins; a device reset decodes as DESELECT.
  static function int decode(dra_in_t pins);
    if (pins.reset_n !== 1'b1) return RM_K_DESELECT;
    if (pins.cs_n === 1'b1) return RM_K_DESELECT;
    case ({
      pins.ras_n, pins.cas_n, pins.we_n
    })
      3'b111:  return RM_K_NOP;
      3'b011:  return RM_K_ACTIVATE;
      3'b101:  return RM_K_READ;
      3'b100:  return RM_K_WRITE;
      3'b010:  return pins.addr[10] ? RM_K_PRECHARGE_ALL : RM_K_PRECHARGE;
      3'b001:  return RM_K_REFRESH;
      3'b000:  return RM_K_MODE_WRITE;
      default: return RM_K_RESERVED;
    endcase
  endfunction

  // Reasons a setting on the pins cannot be judged (0: valid).
  static function int bad_reasons(dra_in_t pins);
    int reasons = 0;
    int sh;
    if (pins.cfg_fgr_mode == 2'd3) reasons |= RM_BAD_MODE;
    if (pins.cfg_postpone_limit > 4'd8) reasons |= RM_BAD_POSTPONE;
    if (pins.cfg_pullin_limit > 4'd8) reasons |= RM_BAD_PULLIN;
    sh = pins.cfg_fgr_mode == 2'd3 ? 0 : int'(pins.cfg_fgr_mode);
    if ((int'(pins.cfg_interval) >> sh) < 1) reasons |= RM_BAD_INTERVAL;
    // In 2x and 4x the interval must divide exactly by the factor.
    if (pins.cfg_fgr_mode != 2'd3 && (int'(pins.cfg_interval) & ((1 << sh) - 1)) != 0)
      reasons |= RM_BAD_REMAINDER;
    return reasons;
  endfunction

  function void block_reset();
    applied = 0;
    tracking = 0;
    bad = 0;
    shift = 0;
    period = 1;
    lim_hi = 0;
    lim_lo = 0;
    timer = 0;
    waiting = 0;
    wait_cycles = 0;
    debt.set_one(0);
    for (int b = 0; b < TB_BANKS; b++) view[b] = RM_UNKNOWN;
    foreach (pulse[i]) begin
      pulse[i]  = 0;
      sticky[i] = 0;
      count[i]  = 0;
    end
    refreshes = 0;
    worst = RM_DEBT_NONE;
    clear_capture();
    ts = 0;
    prev_overdue_tick = 0;
    prev_excess_ref = 0;
  endfunction

  function void clear_capture();
    fe_valid = 0;
    fe_class = 0;
    fe_bank  = 0;
    fe_lo    = 0;
    fe_hi    = 0;
    fe_ts    = 0;
  endfunction

  static function longint sat_add(longint value, bit inc);
    if (inc && value < RM_CNT_MAX) return value + 1;
    return value;
  endfunction

  // One clock edge with the inputs sampled at it.
  function void step(dra_in_t pins);
    int             kind;
    bit             dev_reset;
    bit             cmd_ref;
    bit             cmd_act;
    bit             start;
    bit             waiting_next;
    int             span;
    dra_debt_set    ctrl;
    bit             tick;
    int             delta;
    int             lo_raw;
    int             hi_raw;
    bit             overdue;
    bit             excess;
    bit             bank_evt;
    int             open_bank;
    bit             config_evt;
    bit             raised       [4];
    int             reasons;
    bit             was_exact;
    dra_debt_set    judged;
    int             old_view     [int];
    int             low_code;
    dra_step_info_t ni;

    ni = '{default: 0};
    if (pins.rst_n === 1'b0) begin
      foreach (view[b]) old_view[b] = view[b];
      block_reset();
      synced = 1;
      foreach (view[b]) ni.view_trans[old_view[b]][view[b]]++;
      s0 = pins;
      s0_seen = 1;
      info = ni;
      outputs();
      return;
    end
    if (pins.rst_n !== 1'b1 && synced) model_errors.push_back("rst_n is not 0 or 1 at an edge");
    if (!synced) begin
      s0 = pins;
      s0_seen = 1;
      return;
    end
    if ($isunknown(
            {s0.reset_n, s0.cs_n, s0.ras_n, s0.cas_n, s0.we_n, s0.ba, s0.addr[10]}
        ) || $isunknown(
            {pins.cfg_apply, pins.clear_sticky}
        ))
      model_errors.push_back("an input the model decodes is unknown");

    // S1: the command registered at the last edge.
    dev_reset = s0.reset_n === 1'b0;
    kind = decode(s0);
    cmd_ref = kind == RM_K_REFRESH;
    cmd_act = kind == RM_K_ACTIVATE;
    // The first REFRESH or ACTIVATE after a device reset starts the service.
    start = tracking && waiting && (cmd_ref || cmd_act);
    tick = tracking && !dev_reset && !waiting && timer == 0;
    was_exact = tracking && debt.exact();
    ni.lo_unknown = tracking && debt.unbounded_below;
    ni.hi_unknown = tracking && debt.unbounded_above;
    // The wait began with a device reset, which leaves both bounds known.
    if (start && (debt.unbounded_below || debt.unbounded_above))
      model_errors.push_back("start of service with a bound unknown");

    // Every hypothesis moves with the tick and the REFRESH.
    delta  = int'(tick) - int'(cmd_ref);
    judged = new();
    if (tracking) begin
      foreach (debt.members[i]) judged.add(debt.members[i] + delta);
      // An endless side stays endless: its raw value is its marker.
      judged.unbounded_below = debt.unbounded_below;
      judged.unbounded_above = debt.unbounded_above;
      // At the start of service the controller's timer may already have
      // counted one refresh.
      if (start) judged.add(judged.greatest() + 1);
      lo_raw = judged.least();
      hi_raw = judged.greatest();
    end else begin
      judged.set_one(0);
      lo_raw = 0;
      hi_raw = 0;
    end
    // A violation is reported only when every hypothesis shows it.
    overdue = tracking && judged.all_above(lim_hi);
    excess  = tracking && cmd_ref && judged.all_below(lim_lo);
    // A report proves the crossed limit broken: every debt from that limit on
    // stays a hypothesis, and the controller is no longer taken as legal on
    // that side, so the set has no end there.
    if (overdue) begin
      judged.set_one(lim_hi);
      judged.unbounded_above = 1;
    end else if (excess) begin
      judged.set_one(lim_lo);
      judged.unbounded_below = 1;
    end else if (tracking) begin
      // A hypothesis beyond a limit implies a violation that did not provably
      // happen: the controller is taken as legal, at the limit, on each side
      // where no report has disproved that.
      dra_debt_set kept = new();
      kept.unbounded_below = judged.unbounded_below;
      kept.unbounded_above = judged.unbounded_above;
      foreach (judged.members[i]) begin
        int value = judged.members[i];
        if (!judged.unbounded_below && value < lim_lo) begin
          ni.lo_narrowed = 1;
          value = lim_lo;
        end
        if (!judged.unbounded_above && value > lim_hi) begin
          ni.hi_narrowed = 1;
          value = lim_hi;
        end
        kept.add(value);
      end
      judged = kept;
    end
    // The controller's own debt: at the start of service the judged values
    // are already its debt, at most P; else it lies one below the auditor's
    // count at most. An endless side stays endless.
    ctrl = new();
    ctrl.unbounded_below = judged.unbounded_below;
    ctrl.unbounded_above = judged.unbounded_above;
    foreach (judged.members[i])
    if (start) ctrl.add(judged.members[i] > lim_hi - 1 ? lim_hi - 1 : judged.members[i]);
    else begin
      ctrl.add(judged.members[i] - 1);
      ctrl.add(judged.members[i]);
    end
    waiting_next = dev_reset ? 1'b1 : (cmd_ref || cmd_act) ? 1'b0 : waiting;

    bank_evt = 0;
    open_bank = 0;
    for (int b = TB_BANKS - 1; b >= 0; b--)
    if (view[b] == RM_OPEN) begin
      bank_evt  = 1;
      open_bank = b;
    end
    bank_evt = bank_evt && applied && cmd_ref;
    ni.ref_unknown_only = applied && cmd_ref && !bank_evt;
    if (ni.ref_unknown_only) begin
      bit any_unknown = 0;
      foreach (view[b]) if (view[b] == RM_UNKNOWN) any_unknown = 1;
      ni.ref_unknown_only = any_unknown;
    end
    reasons = bad_reasons(pins);
    config_evt = pins.cfg_apply === 1'b1 && reasons != 0;
    raised = '{overdue, excess, bank_evt, config_evt};

    // Coverage facts of the judgement.
    ni.judged = 1;
    ni.dev_reset = dev_reset;
    ni.kind = kind;
    ni.tracking = tracking;
    ni.tick = tick;
    ni.lo_raw = lo_raw;
    ni.hi_raw = hi_raw;
    ni.raised = raised;
    ni.overdue_again = overdue && prev_overdue_tick;
    ni.excess_again = excess && prev_excess_ref;
    if (tick && !cmd_ref) prev_overdue_tick = overdue;
    if (cmd_ref && !tick) prev_excess_ref = excess;
    if (!tracking) begin
      prev_overdue_tick = 0;
      prev_excess_ref   = 0;
    end
    ni.period = tracking ? period : 0;
    ni.limits_zero = tracking && lim_lo == 0 && lim_hi == 1;
    ni.apply = pins.cfg_apply === 1'b1;
    ni.apply_valid = ni.apply && reasons == 0;
    ni.bad_reasons = ni.apply ? reasons : 0;
    ni.bad_mode = int'(pins.cfg_fgr_mode);
    ni.old_mode = tracking ? shift : -1;
    ni.new_mode = ni.apply_valid ? int'(pins.cfg_fgr_mode) : -1;
    ni.clear = pins.clear_sticky === 1'b1;
    ni.any_event = overdue || excess || bank_evt || config_evt || cmd_ref || tracking;

    // Status, with the events of this cycle.
    low_code = -1;
    for (int c = 3; c >= 0; c--) if (raised[c]) low_code = c;
    foreach (pulse[c]) pulse[c] = raised[c];
    if (pins.clear_sticky === 1'b1) begin
      foreach (sticky[c]) begin
        sticky[c] = raised[c];
        count[c]  = raised[c] ? 1 : 0;
      end
      refreshes = cmd_ref ? 1 : 0;
      clear_capture();
    end else begin
      foreach (sticky[c]) begin
        sticky[c] = sticky[c] | raised[c];
        count[c]  = sat_add(count[c], raised[c]);
      end
      refreshes = sat_add(refreshes, cmd_ref);
    end
    if (!fe_valid && low_code >= 0) begin
      fe_valid = 1;
      fe_class = low_code;
      fe_bank  = low_code == RM_BANK_OPEN ? open_bank : 0;
      fe_lo    = lo_raw;
      fe_hi    = hi_raw;
      fe_ts    = ts;
    end
    // An unknown least debt's raw value is its marker, NONE itself: it adds
    // nothing to the worst debt, and a clear in its cycle leaves NONE.
    if (pins.clear_sticky === 1'b1) worst = tracking ? lo_raw : RM_DEBT_NONE;
    else if (tracking && lo_raw > worst) worst = lo_raw;
    // An apply keeps the worst debt, in the units of the new shift, rounded up.
    ni.worst_before_apply = worst;
    if (pins.cfg_apply === 1'b1 && worst != RM_DEBT_NONE) begin
      int ws = new_shift(pins) - shift;
      int scaled = ws >= 0 ? worst * (1 << ws) : ceil_div(worst, 1 << -ws);
      worst = clamp(scaled, RM_DEBT_MIN, RM_DEBT_MAX);
      ni.worst_scaled_up = ws > 0;
      ni.worst_rounded_up = ws < 0 && scaled * (1 << -ws) != ni.worst_before_apply;
      ni.worst_saturated = scaled != worst;
    end
    foreach (count[c]) ni.saturated[c] = count[c] == RM_CNT_MAX;
    ni.saturated[4] = refreshes == RM_CNT_MAX;
    ni.ts_wrapped = ts == RM_TS_MOD - 1;
    ts = (ts + 1) % RM_TS_MOD;

    // Open-bank view.
    foreach (view[b]) old_view[b] = view[b];
    if (dev_reset) foreach (view[b]) view[b] = RM_CLOSED;
    else if (kind == RM_K_ACTIVATE) view[int'(s0.ba)] = RM_OPEN;
    else if (kind == RM_K_PRECHARGE) view[int'(s0.ba)] = RM_CLOSED;
    else if (kind == RM_K_PRECHARGE_ALL) foreach (view[b]) view[b] = RM_CLOSED;
    else if (kind == RM_K_REFRESH) foreach (view[b]) if (view[b] == RM_OPEN) view[b] = RM_UNKNOWN;
    foreach (view[b]) ni.view_trans[old_view[b]][view[b]]++;

    // Debt bounds and timer for the next cycle, first row that applies.
    ni.start = start;
    // A wait of more than P + I + 2 intervals.
    span = lim_hi - lim_lo + 1;
    ni.long_wait = start && wait_cycles > longint'(span) * longint'(period);
    ni.apply_waiting = pins.cfg_apply === 1'b1 && waiting;
    if (dev_reset) debt.set_one(0);
    else if (pins.cfg_apply === 1'b1) begin
      if (reasons != 0) debt.set_one(0);
      else if (waiting_next) debt.set_one(0);
      else if (!tracking) debt.set_range(-new_pullin(pins), new_postpone(pins));
      else begin
        ni.apply_lo_unknown = ctrl.unbounded_below;
        ni.apply_hi_unknown = ctrl.unbounded_above;
        debt = rescale(ctrl, new_shift(pins), new_pullin(pins), new_postpone(pins), ni);
      end
    end else if (start) debt = ctrl;
    else if (tracking) debt = judged;
    else debt.set_one(0);
    if (dev_reset || pins.cfg_apply === 1'b1 || waiting || !tracking) timer = 0;
    else if (timer == 0) timer = period - 1;
    else timer--;
    wait_cycles = waiting_next ? wait_cycles + 1 : 0;
    waiting = waiting_next;

    // Configuration registers.
    if (pins.cfg_apply === 1'b1) begin
      applied  = 1;
      bad      = reasons != 0;
      tracking = reasons == 0;
      shift    = new_shift(pins);
      period   = int'(pins.cfg_interval) >> shift;
      lim_hi   = new_postpone(pins) + 1;
      lim_lo   = -new_pullin(pins);
    end

    ni.exact_by_narrowing = tracking && !was_exact && debt.exact() &&
        !dev_reset && pins.cfg_apply !== 1'b1 && !overdue && !excess;
    ni.exact_after_dev_reset = tracking && dev_reset;
    info = ni;
    s0 = pins;
    outputs();
  endfunction

  static function int new_shift(dra_in_t pins);
    return pins.cfg_fgr_mode == 2'd3 ? 0 : int'(pins.cfg_fgr_mode);
  endfunction

  static function int new_postpone(dra_in_t pins);
    return int'(pins.cfg_postpone_limit) << new_shift(pins);
  endfunction

  static function int new_pullin(dra_in_t pins);
    return int'(pins.cfg_pullin_limit) << new_shift(pins);
  endfunction

  // Each debt the controller may have, expressed in the new mode, becomes a
  // hypothesis of the new setting. An endless side, clamped like every value
  // on it, ends at the new limit: the apply takes the controller as legal.
  static function dra_debt_set rescale(dra_debt_set from, int to_shift, int pullin, int postpone,
                                       ref dra_step_info_t ni);
    dra_debt_set result = new();
    int s = to_shift - ni.old_mode;
    result.members.delete();
    foreach (from.members[i]) begin
      int d = from.members[i];
      int scaled[2];
      if (s >= 0) scaled = '{d * (1 << s), d * (1 << s)};
      else scaled = '{floor_div(d, 1 << -s), ceil_div(d, 1 << -s)};
      foreach (scaled[j]) begin
        int kept = clamp(scaled[j], -pullin, postpone);
        if (kept != scaled[j]) ni.rescale_clamped = 1;
        result.add(kept);
      end
    end
    if (from.unbounded_below) result.add(-pullin);
    if (from.unbounded_above) result.add(postpone);
    return result;
  endfunction

  function void outputs();
    int lo = debt.least();
    int hi = debt.greatest();
    out.debt_valid = tracking;
    out.debt_lo = TB_DEBT_W'(lo);
    out.debt_hi = TB_DEBT_W'(hi);
    out.debt_exact = tracking && debt.exact();
    out.debt_waiting = waiting;
    out.worst_debt = TB_DEBT_W'(worst);
    out.refresh_count = TB_CNT_W'(refreshes);
    out.cfg_applied = applied;
    out.cfg_bad = bad;
    for (int b = 0; b < TB_BANKS; b++) begin
      out.bank_open[b] = view[b] == RM_OPEN;
      out.bank_unknown[b] = view[b] == RM_UNKNOWN;
    end
    for (int c = 0; c < 4; c++) begin
      out.err_pulse[c]  = pulse[c];
      out.err_sticky[c] = sticky[c];
    end
    out.overdue_count = TB_CNT_W'(count[RM_OVERDUE]);
    out.excess_count = TB_CNT_W'(count[RM_EXCESS]);
    out.bank_open_count = TB_CNT_W'(count[RM_BANK_OPEN]);
    out.config_count = TB_CNT_W'(count[RM_CONFIG]);
    out.first_err_valid = fe_valid;
    out.first_err_class = 2'(fe_class);
    out.first_err_bank = TB_BA_W'(fe_bank);
    out.first_err_lo = TB_DEBT_W'(fe_lo);
    out.first_err_hi = TB_DEBT_W'(fe_hi);
    out.first_err_ts = TB_TS_W'(fe_ts);
  endfunction
endclass

/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on DECLFILENAME */
