// dra_debt_bounds: the least and the greatest refresh debt counted on the
// auditor's timer. Holds the debt at 0 from a device reset to the start of
// service, moves both bounds by each tick and REFRESH, judges OVERDUE and
// EXCESS at the ends that prove them, narrows to the limits, drops the bound
// that a report disproves, and rescales to the new mode at an apply.
module dra_debt_bounds #(
    parameter DEBT_W = 7
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              tracking,
    input  wire              dev_reset,
    input  wire              tick,
    input  wire              cmd_ref,
    input  wire              cmd_act,
    input  wire              cfg_apply,
    input  wire              new_valid,
    input  wire [       1:0] new_shift,
    input  wire [DEBT_W-1:0] new_d_hi,
    input  wire [DEBT_W-1:0] new_d_lo,
    input  wire [       1:0] cur_shift,
    input  wire [DEBT_W-1:0] cur_lim_hi,
    input  wire [DEBT_W-1:0] cur_lim_lo,
    output wire [DEBT_W-1:0] debt_lo,
    output wire [DEBT_W-1:0] debt_hi,
    output wire              debt_exact,
    output wire              waiting,
    output wire [DEBT_W-1:0] lo_raw,
    output wire [DEBT_W-1:0] hi_raw,
    output wire              overdue_evt,
    output wire              excess_evt
);

  `include "dra_defs.vh"

  // A rescale multiplies by up to 4 before the clamp to the new range.
  localparam WIDE_EXT = DRA_SHIFT_MAX;
  localparam WIDE_W = DEBT_W + WIDE_EXT;
  localparam signed [DEBT_W-1:0] DEBT_ZERO = {DEBT_W{1'b0}};
  localparam signed [DEBT_W-1:0] DEBT_ONE = {{(DEBT_W - 1) {1'b0}}, 1'b1};
  localparam signed [DEBT_W-1:0] DEBT_MINUS_ONE = {DEBT_W{1'b1}};
  localparam signed [WIDE_W-1:0] WIDE_ONE = {{(WIDE_W - 1) {1'b0}}, 1'b1};
  // Markers of an unknown bound: the ends of the DEBT_W range, which no known
  // bound reaches, so the registers and outputs carry the state themselves.
  localparam signed [DEBT_W-1:0] LO_UNKNOWN = {1'b1, {(DEBT_W - 1) {1'b0}}};
  localparam signed [DEBT_W-1:0] HI_UNKNOWN = {1'b0, {(DEBT_W - 1) {1'b1}}};

  reg signed  [     DEBT_W-1:0] lo_reg;
  reg signed  [     DEBT_W-1:0] hi_reg;
  reg                           exact_reg;
  reg                           waiting_reg;
  wire                          waiting_next;
  wire                          service_cmd;
  wire                          start;
  wire signed [     DEBT_W-1:0] start_add;
  reg signed  [     DEBT_W-1:0] lo_next;
  reg signed  [     DEBT_W-1:0] hi_next;
  wire                          tracking_next;

  wire signed [     DEBT_W-1:0] lim_hi;
  wire signed [     DEBT_W-1:0] lim_lo;
  wire                          lo_known;
  wire                          hi_known;
  wire signed [     DEBT_W-1:0] delta;
  wire signed [     DEBT_W-1:0] lo_step;
  wire signed [     DEBT_W-1:0] hi_step;
  wire signed [     DEBT_W-1:0] lo_moved;
  wire signed [     DEBT_W-1:0] hi_moved;
  wire                          overdue;
  wire                          excess;
  reg signed  [     DEBT_W-1:0] lo_judged;
  reg signed  [     DEBT_W-1:0] hi_judged;
  wire                          lo_judged_known;
  wire                          hi_judged_known;
  wire signed [     DEBT_W-1:0] ctrl_lo;
  wire signed [     DEBT_W-1:0] ctrl_hi;

  // Rescale at an apply: controller debt range, shifted to the new mode.
  wire signed [     WIDE_W-1:0] new_lo_wide;
  wire signed [     WIDE_W-1:0] new_hi_wide;
  wire signed [     WIDE_W-1:0] ctrl_lo_wide;
  wire signed [     WIDE_W-1:0] ctrl_hi_wide;
  wire                          scale_up;
  wire        [DRA_SHIFT_W-1:0] scale_by;
  wire signed [     WIDE_W-1:0] ceil_add;
  wire signed [     WIDE_W-1:0] hi_ceil_base;
  wire signed [     WIDE_W-1:0] lo_scaled;
  wire signed [     WIDE_W-1:0] hi_scaled;
  // Clamped to the new range, so the top bits are only sign copies.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [     WIDE_W-1:0] lo_rescaled;
  wire signed [     WIDE_W-1:0] hi_rescaled;
  /* verilator lint_on UNUSEDSIGNAL */

  assign lim_hi = cur_lim_hi;
  assign lim_lo = cur_lim_lo;

  // Decoded from the registers, early in the cycle, in parallel with the adders.
  assign lo_known = (lo_reg != LO_UNKNOWN);
  assign hi_known = (hi_reg != HI_UNKNOWN);

  // A controller owes no refresh while it initialises the device: the first
  // REFRESH or ACTIVATE after a device reset starts its service.
  assign service_cmd = cmd_ref || cmd_act;
  assign start = tracking && waiting_reg && service_cmd;
  assign waiting_next = dev_reset || (waiting_reg && !service_cmd);

  // A tick and a REFRESH in the same cycle cancel. At the start of service
  // the controller's timer may already have counted one refresh. An unknown
  // bound does not move, so its raw value stays its marker.
  assign delta = (tick && !cmd_ref) ? DEBT_ONE : (cmd_ref && !tick) ? DEBT_MINUS_ONE : DEBT_ZERO;
  assign start_add = start ? DEBT_ONE : DEBT_ZERO;
  assign lo_step = lo_known ? delta : DEBT_ZERO;
  assign hi_step = hi_known ? delta + start_add : DEBT_ZERO;
  assign lo_moved = tracking ? lo_reg + lo_step : DEBT_ZERO;
  assign hi_moved = tracking ? hi_reg + hi_step : DEBT_ZERO;

  // Only a violation that holds at both ends is provable: the least count
  // above the lagging limit, or the greatest below the pull-in limit. A class
  // whose bound is unknown is not judged.
  assign overdue = tracking && lo_known && (lo_moved > lim_hi);
  assign excess = tracking && cmd_ref && hi_known && (hi_moved < lim_lo);

  // A report proves the controller broke the crossed limit, so the other
  // bound, held at its limit only by taking the controller as legal, becomes
  // unknown; the crossed one sits at its limit so the next interval is judged
  // afresh. Otherwise a known bound beyond a limit is narrowed to it.
  always @* begin
    if (overdue) begin
      lo_judged = lim_hi;
      hi_judged = HI_UNKNOWN;
    end else if (excess) begin
      lo_judged = LO_UNKNOWN;
      hi_judged = lim_lo;
    end else begin
      lo_judged = (lo_known && (lo_moved < lim_lo)) ? lim_lo : lo_moved;
      hi_judged = (hi_known && (hi_moved > lim_hi)) ? lim_hi : hi_moved;
    end
  end

  // OVERDUE needs a known least bound and leaves it known; EXCESS likewise.
  assign lo_judged_known = lo_known && !excess;
  assign hi_judged_known = hi_known && !overdue;

  // The controller's debt lies in [lo - 1, hi] on the auditor's count; at the
  // start of service the judged range is already the controller's, and a
  // legal controller holds at most the postponement limit (lim_hi - 1). Both
  // bounds are known at the start of service, since the wait began at a
  // device reset; elsewhere an unknown least bound keeps its marker.
  assign ctrl_lo = start ? lo_judged : lo_judged_known ? lo_judged - DEBT_ONE : LO_UNKNOWN;
  assign ctrl_hi = (start && (hi_judged == lim_hi)) ? lim_hi - DEBT_ONE : hi_judged;

  // Floor the low end and ceil the high end when going to a coarser mode, so
  // the range never shrinks.
  assign new_lo_wide = {{WIDE_EXT{new_d_lo[DEBT_W-1]}}, new_d_lo};
  assign new_hi_wide = {{WIDE_EXT{new_d_hi[DEBT_W-1]}}, new_d_hi};
  assign ctrl_lo_wide = {{WIDE_EXT{ctrl_lo[DEBT_W-1]}}, ctrl_lo};
  assign ctrl_hi_wide = {{WIDE_EXT{ctrl_hi[DEBT_W-1]}}, ctrl_hi};
  assign scale_up = (new_shift >= cur_shift);
  assign scale_by = scale_up ? (new_shift - cur_shift) : (cur_shift - new_shift);
  // Adding the divisor less one before the arithmetic shift rounds up.
  assign ceil_add = (WIDE_ONE <<< scale_by) - WIDE_ONE;
  assign hi_ceil_base = ctrl_hi_wide + ceil_add;
  assign lo_scaled = scale_up ? (ctrl_lo_wide <<< scale_by) : (ctrl_lo_wide >>> scale_by);
  assign hi_scaled = scale_up ? (ctrl_hi_wide <<< scale_by) : (hi_ceil_base >>> scale_by);
  // An apply takes the controller as legal, as at a late attach: an unknown
  // bound becomes the new setting's limit on its side.
  assign lo_rescaled = (!lo_judged_known || (lo_scaled < new_lo_wide)) ? new_lo_wide
                     : (lo_scaled > new_hi_wide) ? new_hi_wide : lo_scaled;
  assign hi_rescaled = (!hi_judged_known || (hi_scaled > new_hi_wide)) ? new_hi_wide
                     : (hi_scaled < new_lo_wide) ? new_lo_wide : hi_scaled;

  // A device reset makes the debt 0 until the start of service, which keeps
  // the controller's range while the timer restarts; an apply restarts from
  // the full range when nothing was tracked before. Only the tracking row can
  // leave a bound unknown.
  always @* begin
    if (dev_reset) begin
      lo_next = DEBT_ZERO;
      hi_next = DEBT_ZERO;
    end else if (cfg_apply && !new_valid) begin
      lo_next = DEBT_ZERO;
      hi_next = DEBT_ZERO;
    end else if (cfg_apply && waiting_next) begin
      lo_next = DEBT_ZERO;
      hi_next = DEBT_ZERO;
    end else if (cfg_apply && !tracking) begin
      lo_next = new_d_lo;
      hi_next = new_d_hi;
    end else if (cfg_apply) begin
      lo_next = lo_rescaled[DEBT_W-1:0];
      hi_next = hi_rescaled[DEBT_W-1:0];
    end else if (start) begin
      lo_next = ctrl_lo;
      hi_next = ctrl_hi;
    end else if (tracking) begin
      lo_next = lo_judged;
      hi_next = hi_judged;
    end else begin
      lo_next = DEBT_ZERO;
      hi_next = DEBT_ZERO;
    end
  end

  assign tracking_next = cfg_apply ? new_valid : tracking;

  always @(posedge clk) begin
    if (!rst_n) begin
      lo_reg      <= DEBT_ZERO;
      hi_reg      <= DEBT_ZERO;
      exact_reg   <= 1'b0;
      waiting_reg <= 1'b0;
    end else begin
      lo_reg      <= lo_next;
      hi_reg      <= hi_next;
      // Never both unknown, and a known bound lies inside the limits, so a
      // marker never equals the other bound: equal bounds are known ones.
      exact_reg   <= tracking_next && (lo_next == hi_next);
      waiting_reg <= waiting_next;
    end
  end

  assign debt_lo     = lo_reg;
  assign debt_hi     = hi_reg;
  assign debt_exact  = exact_reg;
  assign waiting     = waiting_reg;
  assign lo_raw      = lo_moved;
  assign hi_raw      = hi_moved;
  assign overdue_evt = overdue;
  assign excess_evt  = excess;

endmodule
