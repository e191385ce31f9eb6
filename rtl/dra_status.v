// dra_status: the cycle time stamp, per error class a pulse, a sticky flag and
// a saturating counter, the refresh count, the worst debt and the first-error
// capture; clear_sticky clears all but the time stamp and the pulses.
module dra_status #(
    parameter BA_W   = 4,
    parameter DEBT_W = 7,
    parameter TS_W   = 16,
    parameter CNT_W  = 16
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              clear_sticky,
    input  wire              cfg_apply,
    input  wire              tracking,
    input  wire [       1:0] cur_shift,
    input  wire [       1:0] new_shift,
    input  wire              cmd_ref,
    input  wire              overdue_evt,
    input  wire              excess_evt,
    input  wire              bank_open_evt,
    input  wire              config_evt,
    input  wire [  BA_W-1:0] open_bank,
    input  wire [DEBT_W-1:0] lo_raw,
    input  wire [DEBT_W-1:0] hi_raw,
    output wire [       3:0] err_pulse,
    output wire [       3:0] err_sticky,
    output wire [ CNT_W-1:0] overdue_count,
    output wire [ CNT_W-1:0] excess_count,
    output wire [ CNT_W-1:0] bank_open_count,
    output wire [ CNT_W-1:0] config_count,
    output wire [ CNT_W-1:0] refresh_count,
    output wire [DEBT_W-1:0] worst_debt,
    output wire              first_err_valid,
    output wire [       1:0] first_err_class,
    output wire [  BA_W-1:0] first_err_bank,
    output wire [DEBT_W-1:0] first_err_lo,
    output wire [DEBT_W-1:0] first_err_hi,
    output wire [  TS_W-1:0] first_err_ts
);

  `include "dra_defs.vh"

  // Counter slots: the error classes at their class code, then REFRESH.
  localparam CNT_REFRESH = DRA_ERR_CLASSES;
  localparam COUNTERS = DRA_ERR_CLASSES + 1;

  localparam [CNT_W-1:0] CNT_ZERO = {CNT_W{1'b0}};
  localparam [CNT_W-1:0] CNT_ONE = {{(CNT_W - 1) {1'b0}}, 1'b1};
  localparam [CNT_W-1:0] CNT_MAX = {CNT_W{1'b1}};
  localparam [TS_W-1:0] TS_ZERO = {TS_W{1'b0}};
  localparam [TS_W-1:0] TS_ONE = {{(TS_W - 1) {1'b0}}, 1'b1};
  localparam [BA_W-1:0] BANK_ZERO = {BA_W{1'b0}};
  localparam [DEBT_W-1:0] DEBT_ZERO = {DEBT_W{1'b0}};
  // No known debt reaches the most negative value: it reads "nothing seen",
  // and it is also the marker of an unknown least bound.
  localparam [DEBT_W-1:0] DEBT_NONE = {1'b1, {(DEBT_W - 1) {1'b0}}};
  // The worst debt rescaled to a finer mode grows by up to the largest factor
  // before it saturates to the range of a debt value.
  localparam WIDE_EXT = DRA_SHIFT_MAX;
  localparam WIDE_W = DEBT_W + WIDE_EXT;
  localparam signed [WIDE_W-1:0] WIDE_ONE = {{(WIDE_W - 1) {1'b0}}, 1'b1};
  localparam signed [WIDE_W-1:0] WORST_MIN = DRA_DEBT_MIN[WIDE_W-1:0];
  localparam signed [WIDE_W-1:0] WORST_MAX = DRA_DEBT_MAX[WIDE_W-1:0];
  localparam [DRA_ERR_CLASS_W-1:0] CLASS_ZERO = {DRA_ERR_CLASS_W{1'b0}};
  localparam [DRA_ERR_CLASS_W-1:0] CLASS_OVERDUE = DRA_ERR_OVERDUE;
  localparam [DRA_ERR_CLASS_W-1:0] CLASS_EXCESS = DRA_ERR_EXCESS;
  localparam [DRA_ERR_CLASS_W-1:0] CLASS_BANK_OPEN = DRA_ERR_BANK_OPEN;
  localparam [DRA_ERR_CLASS_W-1:0] CLASS_CONFIG = DRA_ERR_CONFIG;

  // Classes raised in this S1 cycle, bit = class code.
  wire        [DRA_ERR_CLASSES-1:0] err_raised;
  wire        [       COUNTERS-1:0] count_event;
  wire                              first_err_take;
  wire                              worst_take;

  reg         [           TS_W-1:0] ts_reg;
  reg         [DRA_ERR_CLASSES-1:0] err_pulse_reg;
  reg         [DRA_ERR_CLASSES-1:0] err_sticky_reg;
  reg         [DRA_ERR_CLASSES-1:0] err_sticky_next;
  // Counter k at bits [k*CNT_W +: CNT_W].
  reg         [ COUNTERS*CNT_W-1:0] count_reg;
  reg         [ COUNTERS*CNT_W-1:0] count_next;
  reg         [         DEBT_W-1:0] worst_reg;
  reg         [         DEBT_W-1:0] worst_next;
  reg         [         DEBT_W-1:0] worst_seen;
  wire signed [         WIDE_W-1:0] worst_wide;
  wire                              scale_up;
  wire        [    DRA_SHIFT_W-1:0] scale_by;
  wire signed [         WIDE_W-1:0] worst_ceil_base;
  wire signed [         WIDE_W-1:0] worst_scaled;
  // Saturated to the debt range, so the top bits are only sign copies.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [         WIDE_W-1:0] worst_rescaled;
  /* verilator lint_on UNUSEDSIGNAL */
  reg                               first_err_valid_reg;
  reg         [DRA_ERR_CLASS_W-1:0] first_err_class_reg;
  reg         [           BA_W-1:0] first_err_bank_reg;
  reg         [         DEBT_W-1:0] first_err_lo_reg;
  reg         [         DEBT_W-1:0] first_err_hi_reg;
  reg         [           TS_W-1:0] first_err_ts_reg;
  reg                               first_err_valid_next;
  reg         [DRA_ERR_CLASS_W-1:0] first_err_class_next;
  reg         [           BA_W-1:0] first_err_bank_next;
  reg         [         DEBT_W-1:0] first_err_lo_next;
  reg         [         DEBT_W-1:0] first_err_hi_next;
  reg         [           TS_W-1:0] first_err_ts_next;
  // Class and bank of the lowest class code raised this cycle.
  reg         [DRA_ERR_CLASS_W-1:0] lowest_class;
  reg         [           BA_W-1:0] lowest_bank;
  integer                           counter;

  assign err_raised[DRA_ERR_OVERDUE] = overdue_evt;
  assign err_raised[DRA_ERR_EXCESS] = excess_evt;
  assign err_raised[DRA_ERR_BANK_OPEN] = bank_open_evt;
  assign err_raised[DRA_ERR_CONFIG] = config_evt;

  assign count_event[DRA_ERR_CLASSES-1:0] = err_raised;
  assign count_event[CNT_REFRESH] = cmd_ref;

  // A clear takes in this cycle's events afresh, so nothing raised in the
  // clearing cycle is lost. Counters saturate instead of wrapping, so a
  // large count never reads as a small one.
  always @* begin
    for (counter = 0; counter < COUNTERS; counter = counter + 1) begin
      if (clear_sticky) begin
        count_next[counter*CNT_W+:CNT_W] = count_event[counter] ? CNT_ONE : CNT_ZERO;
      end else if (count_event[counter] && (count_reg[counter*CNT_W+:CNT_W] != CNT_MAX)) begin
        count_next[counter*CNT_W+:CNT_W] = count_reg[counter*CNT_W+:CNT_W] + CNT_ONE;
      end else begin
        count_next[counter*CNT_W+:CNT_W] = count_reg[counter*CNT_W+:CNT_W];
      end
    end
  end

  always @* begin
    err_sticky_next = err_raised | (clear_sticky ? {DRA_ERR_CLASSES{1'b0}} : err_sticky_reg);
  end

  // The worst debt is the largest provable count since the last clear. An
  // unknown least bound arrives as its marker, the same value as NONE, so a
  // cycle with no least debt known adds nothing, even at a clear.
  assign worst_take = tracking && ($signed(lo_raw) > $signed(worst_reg));

  always @* begin
    if (clear_sticky) begin
      worst_seen = tracking ? lo_raw : DEBT_NONE;
    end else if (worst_take) begin
      worst_seen = lo_raw;
    end else begin
      worst_seen = worst_reg;
    end
  end

  // Its units are the mode's: an apply rescales it as the bounds rescale
  // their greatest value, rounding up when going to a coarser mode so that
  // the worst never reads better than it was.
  assign worst_wide = {{WIDE_EXT{worst_seen[DEBT_W-1]}}, worst_seen};
  assign scale_up = (new_shift >= cur_shift);
  assign scale_by = scale_up ? (new_shift - cur_shift) : (cur_shift - new_shift);
  assign worst_ceil_base = worst_wide + (WIDE_ONE <<< scale_by) - WIDE_ONE;
  assign worst_scaled = scale_up ? (worst_wide <<< scale_by) : (worst_ceil_base >>> scale_by);
  assign worst_rescaled = (worst_scaled > WORST_MAX) ? WORST_MAX
                        : (worst_scaled < WORST_MIN) ? WORST_MIN : worst_scaled;

  always @* begin
    if (cfg_apply && (worst_seen != DEBT_NONE)) begin
      worst_next = worst_rescaled[DEBT_W-1:0];
    end else begin
      worst_next = worst_seen;
    end
  end

  // Lowest class code wins; only BANK_OPEN names a bank.
  always @* begin
    lowest_class = CLASS_ZERO;
    lowest_bank  = BANK_ZERO;
    if (err_raised[DRA_ERR_OVERDUE]) begin
      lowest_class = CLASS_OVERDUE;
    end else if (err_raised[DRA_ERR_EXCESS]) begin
      lowest_class = CLASS_EXCESS;
    end else if (err_raised[DRA_ERR_BANK_OPEN]) begin
      lowest_class = CLASS_BANK_OPEN;
      lowest_bank  = open_bank;
    end else if (err_raised[DRA_ERR_CONFIG]) begin
      lowest_class = CLASS_CONFIG;
    end
  end

  assign first_err_take = (clear_sticky || !first_err_valid_reg) && (|err_raised);

  always @* begin
    first_err_valid_next = first_err_valid_reg;
    first_err_class_next = first_err_class_reg;
    first_err_bank_next  = first_err_bank_reg;
    first_err_lo_next    = first_err_lo_reg;
    first_err_hi_next    = first_err_hi_reg;
    first_err_ts_next    = first_err_ts_reg;
    if (first_err_take) begin
      first_err_valid_next = 1'b1;
      first_err_class_next = lowest_class;
      first_err_bank_next  = lowest_bank;
      first_err_lo_next    = lo_raw;
      first_err_hi_next    = hi_raw;
      first_err_ts_next    = ts_reg;
    end else if (clear_sticky) begin
      first_err_valid_next = 1'b0;
      first_err_class_next = CLASS_ZERO;
      first_err_bank_next  = BANK_ZERO;
      first_err_lo_next    = DEBT_ZERO;
      first_err_hi_next    = DEBT_ZERO;
      first_err_ts_next    = TS_ZERO;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ts_reg              <= TS_ZERO;
      err_pulse_reg       <= {DRA_ERR_CLASSES{1'b0}};
      err_sticky_reg      <= {DRA_ERR_CLASSES{1'b0}};
      count_reg           <= {(COUNTERS * CNT_W) {1'b0}};
      worst_reg           <= DEBT_NONE;
      first_err_valid_reg <= 1'b0;
      first_err_class_reg <= CLASS_ZERO;
      first_err_bank_reg  <= BANK_ZERO;
      first_err_lo_reg    <= DEBT_ZERO;
      first_err_hi_reg    <= DEBT_ZERO;
      first_err_ts_reg    <= TS_ZERO;
    end else begin
      ts_reg              <= ts_reg + TS_ONE;
      err_pulse_reg       <= err_raised;
      err_sticky_reg      <= err_sticky_next;
      count_reg           <= count_next;
      worst_reg           <= worst_next;
      first_err_valid_reg <= first_err_valid_next;
      first_err_class_reg <= first_err_class_next;
      first_err_bank_reg  <= first_err_bank_next;
      first_err_lo_reg    <= first_err_lo_next;
      first_err_hi_reg    <= first_err_hi_next;
      first_err_ts_reg    <= first_err_ts_next;
    end
  end

  assign err_pulse       = err_pulse_reg;
  assign err_sticky      = err_sticky_reg;
  assign overdue_count   = count_reg[DRA_ERR_OVERDUE*CNT_W+:CNT_W];
  assign excess_count    = count_reg[DRA_ERR_EXCESS*CNT_W+:CNT_W];
  assign bank_open_count = count_reg[DRA_ERR_BANK_OPEN*CNT_W+:CNT_W];
  assign config_count    = count_reg[DRA_ERR_CONFIG*CNT_W+:CNT_W];
  assign refresh_count   = count_reg[CNT_REFRESH*CNT_W+:CNT_W];
  assign worst_debt      = worst_reg;
  assign first_err_valid = first_err_valid_reg;
  assign first_err_class = first_err_class_reg;
  assign first_err_bank  = first_err_bank_reg;
  assign first_err_lo    = first_err_lo_reg;
  assign first_err_hi    = first_err_hi_reg;
  assign first_err_ts    = first_err_ts_reg;

endmodule
