// dra_debt_bounds_checker: the least bound never above the greatest, a known
// bound in its declared range, never both unknown, a violation only when it
// holds at both ends (and never hidden when it does), the wait for the start
// of service, narrowing, the bounds after a report (the crossed one at the
// limit, the other unknown until an anchor) and the apply rescale recomputed
// here in integer arithmetic from the specification's rules.
module dra_debt_bounds_checker #(
    parameter int DEBT_W = 7
) (
    input logic              clk,
    input logic              rst_n,
    input logic              tracking,
    input logic              dev_reset,
    input logic              tick,
    input logic              cmd_ref,
    input logic              cmd_act,
    input logic              cfg_apply,
    input logic              new_valid,
    input logic [       1:0] new_shift,
    input logic [DEBT_W-1:0] new_d_hi,
    input logic [DEBT_W-1:0] new_d_lo,
    input logic [       1:0] cur_shift,
    input logic [DEBT_W-1:0] cur_lim_hi,
    input logic [DEBT_W-1:0] cur_lim_lo,
    input logic [DEBT_W-1:0] debt_lo,
    input logic [DEBT_W-1:0] debt_hi,
    input logic              debt_exact,
    input logic              waiting,
    input logic [DEBT_W-1:0] lo_raw,
    input logic [DEBT_W-1:0] hi_raw,
    input logic              overdue_evt,
    input logic              excess_evt
);

  // The markers of an unknown bound: the two ends of the DEBT_W range.
  localparam int LO_UNKNOWN = -(1 << (DEBT_W - 1));
  localparam int HI_UNKNOWN = (1 << (DEBT_W - 1)) - 1;

  // Every value as a plain integer, so the arithmetic below cannot wrap.
  int lo, hi, lim_hi, lim_lo, raw_lo, raw_hi, delta;
  int judged_lo, judged_hi, rescaled_lo, rescaled_hi, d_hi, d_lo, ctrl_lo, ctrl_hi;
  logic expect_overdue, expect_excess, start, expect_waiting;
  logic lo_unknown, hi_unknown;

  function automatic int floor_div(int value, int divisor);
    return (value >= 0) ? value / divisor : -((-value + divisor - 1) / divisor);
  endfunction

  function automatic int clamp(int value, int low, int high);
    return (value < low) ? low : (value > high) ? high : value;
  endfunction

  always_comb begin
    lo = int'($signed(debt_lo));
    hi = int'($signed(debt_hi));
    lim_hi = int'($signed(cur_lim_hi));
    lim_lo = int'($signed(cur_lim_lo));
    d_hi = int'($signed(new_d_hi));
    d_lo = int'($signed(new_d_lo));
    delta = int'(tick) - int'(cmd_ref);
    lo_unknown = lo == LO_UNKNOWN;
    hi_unknown = hi == HI_UNKNOWN;
    // The start of service takes the debt as 0 or 1 before its command.
    start = tracking && waiting && (cmd_ref || cmd_act);
    expect_waiting = dev_reset || (waiting && !(cmd_ref || cmd_act));
    // An unknown bound stays unknown: its raw value is its marker.
    raw_lo = !tracking ? 0 : lo_unknown ? LO_UNKNOWN : lo + delta;
    raw_hi = !tracking ? 0 : hi_unknown ? HI_UNKNOWN : hi + delta + int'(start);
    // A class is not judged while its bound is unknown.
    expect_overdue = tracking && !lo_unknown && (raw_lo > lim_hi);
    expect_excess = tracking && cmd_ref && !hi_unknown && (raw_hi < lim_lo);
    // After a report the crossed bound is the limit and the other unknown.
    if (expect_overdue) begin
      judged_lo = lim_hi;
      judged_hi = HI_UNKNOWN;
    end else if (expect_excess) begin
      judged_lo = LO_UNKNOWN;
      judged_hi = lim_lo;
    end else begin
      judged_lo = lo_unknown ? LO_UNKNOWN : (raw_lo < lim_lo) ? lim_lo : raw_lo;
      judged_hi = hi_unknown ? HI_UNKNOWN : (raw_hi > lim_hi) ? lim_hi : raw_hi;
    end
    // The controller's debt: one below the auditor's count at most, or at the
    // start of service the judged range itself, legal up to lim_hi - 1.
    ctrl_lo = (judged_lo == LO_UNKNOWN) ? LO_UNKNOWN : start ? judged_lo : judged_lo - 1;
    ctrl_hi = (judged_hi == HI_UNKNOWN) ? HI_UNKNOWN :
        (start && (judged_hi > lim_hi - 1)) ? lim_hi - 1 : judged_hi;
    // Scaled to the new mode; an unknown bound becomes the new limit.
    if (new_shift >= cur_shift) begin
      rescaled_lo = ctrl_lo * (1 << (new_shift - cur_shift));
      rescaled_hi = ctrl_hi * (1 << (new_shift - cur_shift));
    end else begin
      rescaled_lo = floor_div(ctrl_lo, 1 << (cur_shift - new_shift));
      rescaled_hi = -floor_div(-ctrl_hi, 1 << (cur_shift - new_shift));
    end
    rescaled_lo = (ctrl_lo == LO_UNKNOWN) ? d_lo : clamp(rescaled_lo, d_lo, d_hi);
    rescaled_hi = (ctrl_hi == HI_UNKNOWN) ? d_hi : clamp(rescaled_hi, d_lo, d_hi);
  end

  logic past_rst_n, past_tracking, past_dev_reset, past_apply, past_new_valid;
  logic past_start, past_expect_waiting;
  logic past_lo_unknown, past_hi_unknown, past_overdue, past_excess;
  int past_judged_lo, past_judged_hi, past_rescaled_lo, past_rescaled_hi, past_lo, past_hi;
  int past_d_lo, past_d_hi, past_ctrl_lo, past_ctrl_hi;

  always_ff @(posedge clk) begin
    past_rst_n          <= rst_n;
    past_tracking       <= tracking;
    past_dev_reset      <= dev_reset;
    past_apply          <= cfg_apply;
    past_new_valid      <= new_valid;
    past_judged_lo      <= judged_lo;
    past_judged_hi      <= judged_hi;
    past_rescaled_lo    <= rescaled_lo;
    past_rescaled_hi    <= rescaled_hi;
    past_lo             <= lo;
    past_hi             <= hi;
    past_d_lo           <= d_lo;
    past_d_hi           <= d_hi;
    past_start          <= start;
    past_expect_waiting <= expect_waiting;
    past_ctrl_lo        <= ctrl_lo;
    past_ctrl_hi        <= ctrl_hi;
    past_lo_unknown     <= lo_unknown;
    past_hi_unknown     <= hi_unknown;
    past_overdue        <= overdue_evt;
    past_excess         <= excess_evt;
  end

  wire run = past_rst_n && !past_dev_reset && !past_apply;

  a_lo_not_above_hi :
  assert property (@(posedge clk) disable iff (!rst_n) lo <= hi)
  else $error("dra_debt_bounds: least bound %0d above the greatest %0d", lo, hi);

  a_never_both_unknown :
  assert property (@(posedge clk) disable iff (!rst_n) !(lo_unknown && hi_unknown))
  else $error("dra_debt_bounds: both bounds unknown");

  a_bounds_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      tracking |-> (lo_unknown || ((lo >= lim_lo) && (lo <= lim_hi)))
          && (hi_unknown || ((hi >= lim_lo) && (hi <= lim_hi))))
  else $error("dra_debt_bounds: bounds %0d..%0d outside %0d..%0d", lo, hi, lim_lo, lim_hi);

  a_zero_untracked :
  assert property (@(posedge clk) disable iff (!rst_n) !tracking |-> (lo == 0) && (hi == 0))
  else $error("dra_debt_bounds: bounds %0d..%0d while not tracked", lo, hi);

  a_exact_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_rst_n |-> debt_exact == (tracking && !lo_unknown && !hi_unknown && (lo == hi)))
  else $error("dra_debt_bounds: debt_exact %b with bounds %0d..%0d", debt_exact, lo, hi);

  a_raw_values :
  assert property (@(posedge clk) disable iff (!rst_n) (int'($signed(
      lo_raw
  )) == raw_lo) && (int'($signed(
      hi_raw
  )) == raw_hi))
  else
    $error(
        "dra_debt_bounds: raw %0d..%0d, expected %0d..%0d",
        $signed(
            lo_raw
        ),
        $signed(
            hi_raw
        ),
        raw_lo,
        raw_hi
    );

  // Provable: the least count is above the lagging limit after a tick, or the
  // greatest is below the pull-in limit after a REFRESH; and never hidden.
  a_overdue_provable :
  assert property (@(posedge clk) disable iff (!rst_n)
      overdue_evt |-> tracking && !waiting && tick && !cmd_ref && !lo_unknown && (lo + 1 > lim_hi))
  else $error("dra_debt_bounds: OVERDUE with least bound %0d, limit %0d", lo, lim_hi);

  a_excess_provable :
  assert property (@(posedge clk) disable iff (!rst_n)
      excess_evt |-> tracking && !waiting && cmd_ref && !tick && !hi_unknown && (hi - 1 < lim_lo))
  else $error("dra_debt_bounds: EXCESS with greatest bound %0d, limit %0d", hi, lim_lo);

  // The other class is not judged while its bound is unknown.
  a_no_excess_hi_unknown :
  assert property (@(posedge clk) disable iff (!rst_n) hi_unknown |-> !excess_evt)
  else $error("dra_debt_bounds: EXCESS with the greatest bound unknown");

  a_no_overdue_lo_unknown :
  assert property (@(posedge clk) disable iff (!rst_n) lo_unknown |-> !overdue_evt)
  else $error("dra_debt_bounds: OVERDUE with the least bound unknown");

  a_violation_not_hidden :
  assert property (@(posedge clk) disable iff (!rst_n)
      (overdue_evt == expect_overdue) && (excess_evt == expect_excess))
  else
    $error(
        "dra_debt_bounds: overdue %b excess %b, provable %b %b",
        overdue_evt,
        excess_evt,
        expect_overdue,
        expect_excess
    );

  a_next_tracked :
  assert property (@(posedge clk) disable iff (!rst_n)
      run && past_tracking && !past_start |-> (lo == past_judged_lo) && (hi == past_judged_hi))
  else
    $error(
        "dra_debt_bounds: bounds %0d..%0d, expected %0d..%0d",
        lo,
        hi,
        past_judged_lo,
        past_judged_hi
    );

  a_step_at_most_one :
  assert property (@(posedge clk) disable iff (!rst_n)
      run && past_tracking |-> (past_lo_unknown || lo_unknown || ((lo - past_lo <= 1) && (past_lo - lo <= 1)))
          && (past_hi_unknown || hi_unknown || ((hi - past_hi <= 1) && (past_hi - hi <= 1))))
  else $error("dra_debt_bounds: bounds jumped from %0d..%0d to %0d..%0d", past_lo, past_hi, lo, hi);

  // After a report: the crossed bound at the limit, the other unknown.
  a_after_overdue :
  assert property (@(posedge clk) disable iff (!rst_n)
      run && past_overdue |-> (lo == lim_hi) && hi_unknown)
  else $error("dra_debt_bounds: bounds %0d..%0d after an OVERDUE, limit %0d", lo, hi, lim_hi);

  a_after_excess :
  assert property (@(posedge clk) disable iff (!rst_n)
      run && past_excess |-> lo_unknown && (hi == lim_lo))
  else $error("dra_debt_bounds: bounds %0d..%0d after an EXCESS, limit %0d", lo, hi, lim_lo);

  // An unknown bound stays the marker until an anchor (device reset, apply,
  // block reset), and becomes it only by a report of the other class.
  a_unknown_lo_kept :
  assert property (@(posedge clk) disable iff (!rst_n) run && past_lo_unknown |-> lo_unknown)
  else $error("dra_debt_bounds: unknown least bound became %0d without an anchor", lo);

  a_unknown_hi_kept :
  assert property (@(posedge clk) disable iff (!rst_n) run && past_hi_unknown |-> hi_unknown)
  else $error("dra_debt_bounds: unknown greatest bound became %0d without an anchor", hi);

  a_lo_unknown_by_excess :
  assert property (@(posedge clk) disable iff (!rst_n)
      lo_unknown && !past_lo_unknown |-> past_rst_n && past_excess)
  else $error("dra_debt_bounds: least bound unknown without an EXCESS");

  a_hi_unknown_by_overdue :
  assert property (@(posedge clk) disable iff (!rst_n)
      hi_unknown && !past_hi_unknown |-> past_rst_n && past_overdue)
  else $error("dra_debt_bounds: greatest bound unknown without an OVERDUE");

  // Every anchor leaves both bounds known.
  a_anchor_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      !past_rst_n || past_dev_reset || past_apply |-> !lo_unknown && !hi_unknown)
  else $error("dra_debt_bounds: bound %0d..%0d unknown after an anchor", lo, hi);

  a_zero_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n) !past_rst_n |-> (lo == 0) && (hi == 0))
  else $error("dra_debt_bounds: bounds %0d..%0d after a block reset", lo, hi);

  // From a device reset to the start of service the debt is 0, not owed.
  a_waiting_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_rst_n |-> waiting == past_expect_waiting)
  else $error("dra_debt_bounds: waiting %b, expected %b", waiting, past_expect_waiting);

  a_waiting_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n) !past_rst_n |-> !waiting)
  else $error("dra_debt_bounds: waiting after a block reset");

  a_waiting_holds_zero :
  assert property (@(posedge clk) disable iff (!rst_n) waiting |-> (lo == 0) && (hi == 0))
  else $error("dra_debt_bounds: bounds %0d..%0d while waiting", lo, hi);

  a_no_judgement_while_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) waiting |-> !overdue_evt && !excess_evt)
  else $error("dra_debt_bounds: OVERDUE or EXCESS before the start of service");

  a_start_of_service :
  assert property (@(posedge clk) disable iff (!rst_n)
      run && past_start |-> (lo == past_ctrl_lo) && (hi == past_ctrl_hi))
  else
    $error(
        "dra_debt_bounds: bounds %0d..%0d after the start of service, expected %0d..%0d",
        lo,
        hi,
        past_ctrl_lo,
        past_ctrl_hi
    );

  // Legal at the start of service: never more than the postponement limit.
  a_start_in_legal_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      run && past_start |-> (lo >= lim_lo) && (hi <= lim_hi - 1) && (lo <= hi))
  else $error("dra_debt_bounds: bounds %0d..%0d after the start of service", lo, hi);

  a_device_reset_exact :
  assert property (@(posedge clk) disable iff (!rst_n) past_rst_n && past_dev_reset |-> (lo == 0) && (hi == 0))
  else $error("dra_debt_bounds: bounds %0d..%0d after a device reset cycle", lo, hi);

  a_apply_full_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_rst_n && !past_dev_reset && past_apply && past_new_valid && !past_tracking
          && !past_expect_waiting |-> (lo == past_d_lo) && (hi == past_d_hi))
  else
    $error(
        "dra_debt_bounds: bounds %0d..%0d after a first apply, range %0d..%0d",
        lo,
        hi,
        past_d_lo,
        past_d_hi
    );

  a_apply_rescale :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_rst_n && !past_dev_reset && past_apply && past_new_valid && past_tracking
          && !past_expect_waiting |-> (lo == past_rescaled_lo) && (hi == past_rescaled_hi))
  else
    $error(
        "dra_debt_bounds: bounds %0d..%0d after a rescale, expected %0d..%0d",
        lo,
        hi,
        past_rescaled_lo,
        past_rescaled_hi
    );

  // Meaningful in a four-state simulator or on a netlist.
  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) past_rst_n |-> !$isunknown(
      {debt_lo, debt_hi, debt_exact, waiting, overdue_evt, excess_evt}
  ))
  else $error("dra_debt_bounds: unknown bound or event after reset");

  c_overdue :
  cover property (@(posedge clk) disable iff (!rst_n) overdue_evt);
  c_excess :
  cover property (@(posedge clk) disable iff (!rst_n) excess_evt);
  c_lo_narrowed :
  cover property (@(posedge clk) disable iff (!rst_n)
      tracking && !expect_excess && !lo_unknown && (raw_lo < lim_lo));
  c_hi_narrowed :
  cover property (@(posedge clk) disable iff (!rst_n)
      tracking && !expect_overdue && !hi_unknown && (raw_hi > lim_hi));
  c_lo_unknown :
  cover property (@(posedge clk) disable iff (!rst_n) tracking && lo_unknown);
  c_hi_unknown :
  cover property (@(posedge clk) disable iff (!rst_n) tracking && hi_unknown);
  c_tick_lo_unknown :
  cover property (@(posedge clk) disable iff (!rst_n) lo_unknown && tick && !cmd_ref);
  c_tick_hi_unknown :
  cover property (@(posedge clk) disable iff (!rst_n) hi_unknown && tick && !cmd_ref);
  c_refresh_lo_unknown :
  cover property (@(posedge clk) disable iff (!rst_n) lo_unknown && cmd_ref && !tick);
  c_refresh_hi_unknown :
  cover property (@(posedge clk) disable iff (!rst_n) hi_unknown && cmd_ref && !tick);
  c_apply_lo_unknown :
  cover property (@(posedge clk) disable iff (!rst_n)
      cfg_apply && new_valid && tracking && !dev_reset && (ctrl_lo == LO_UNKNOWN));
  c_apply_hi_unknown :
  cover property (@(posedge clk) disable iff (!rst_n)
      cfg_apply && new_valid && tracking && !dev_reset && (ctrl_hi == HI_UNKNOWN));
  c_exact_by_narrowing :
  cover property (@(posedge clk) disable iff (!rst_n)
      run && past_tracking && (past_lo != past_hi) && tracking && (lo == hi));
  c_tick_and_refresh :
  cover property (@(posedge clk) disable iff (!rst_n) tracking && tick && cmd_ref);
  c_rescale_clamped :
  cover property (@(posedge clk) disable iff (!rst_n)
      cfg_apply && new_valid && tracking && !dev_reset && (ctrl_hi != HI_UNKNOWN)
          && (rescaled_hi == d_hi) && (judged_hi > 0));
  c_start_by_refresh :
  cover property (@(posedge clk) disable iff (!rst_n) start && cmd_ref);
  c_start_by_activate :
  cover property (@(posedge clk) disable iff (!rst_n) start && cmd_act);
  c_start_limits_zero :
  cover property (@(posedge clk) disable iff (!rst_n) start && (lim_lo == 0) && (lim_hi == 1));
  c_start_in_apply :
  cover property (@(posedge clk) disable iff (!rst_n) start && cfg_apply && new_valid);
  c_apply_while_waiting :
  cover property (@(posedge clk) disable iff (!rst_n) waiting && cfg_apply && new_valid && !start);
  c_apply_waiting_untracked :
  cover property (@(posedge clk) disable iff (!rst_n) waiting && cfg_apply && new_valid && !tracking);
  c_rescale_down :
  cover property (@(posedge clk) disable iff (!rst_n)
      cfg_apply && new_valid && tracking && !dev_reset && (new_shift < cur_shift));

endmodule

bind dra_debt_bounds dra_debt_bounds_checker #(.DEBT_W(DEBT_W)) u_dra_debt_bounds_checker (.*);
