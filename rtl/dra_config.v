// dra_config: the settings taken on a cfg_apply pulse. Checks that a setting
// can be judged and turns it into the figures of its fine-granularity mode:
// timer reload, shift and both limits, registered as the setting in force.
module dra_config #(
    parameter INTERVAL_W = 16,
    parameter DEBT_W     = 7
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  cfg_apply,
    input  wire [INTERVAL_W-1:0] cfg_interval,
    input  wire [           1:0] cfg_fgr_mode,
    input  wire [           3:0] cfg_postpone_limit,
    input  wire [           3:0] cfg_pullin_limit,
    output wire                  new_valid,
    output wire [           1:0] new_shift,
    output wire [    DEBT_W-1:0] new_d_hi,
    output wire [    DEBT_W-1:0] new_d_lo,
    output wire                  config_evt,
    output wire                  applied,
    output wire                  tracking,
    output wire                  cfg_bad,
    output wire [           1:0] cur_shift,
    output wire [INTERVAL_W-1:0] cur_interval_m1,
    output wire [    DEBT_W-1:0] cur_lim_hi,
    output wire [    DEBT_W-1:0] cur_lim_lo
);

  `include "dra_defs.vh"

  localparam [INTERVAL_W-1:0] INTERVAL_ZERO = {INTERVAL_W{1'b0}};
  localparam [INTERVAL_W-1:0] INTERVAL_ONE = {{(INTERVAL_W - 1) {1'b0}}, 1'b1};
  localparam [DEBT_W-1:0] DEBT_ZERO = {DEBT_W{1'b0}};
  localparam [DEBT_W-1:0] DEBT_ONE = {{(DEBT_W - 1) {1'b0}}, 1'b1};
  localparam [DRA_SHIFT_W-1:0] SHIFT_ZERO = {DRA_SHIFT_W{1'b0}};

  wire                   mode_reserved;
  wire [DRA_SHIFT_W-1:0] shift_pins;
  wire [ INTERVAL_W-1:0] interval_eff;
  wire                   interval_whole;
  wire [     DEBT_W-1:0] postpone_wide;
  wire [     DEBT_W-1:0] pullin_wide;
  wire [     DEBT_W-1:0] postpone_eff;
  wire [     DEBT_W-1:0] pullin_eff;

  reg                    applied_reg;
  reg                    tracking_reg;
  reg                    cfg_bad_reg;
  reg  [DRA_SHIFT_W-1:0] cur_shift_reg;
  reg  [ INTERVAL_W-1:0] cur_interval_m1_reg;
  reg  [     DEBT_W-1:0] cur_lim_hi_reg;
  reg  [     DEBT_W-1:0] cur_lim_lo_reg;

  // The mode code is the shift for 1x, 2x and 4x; the reserved code is never
  // judged, so its shift only has to be defined.
  assign mode_reserved = (cfg_fgr_mode == DRA_FGR_RESERVED);
  assign shift_pins = mode_reserved ? SHIFT_ZERO : cfg_fgr_mode;
  assign interval_eff = cfg_interval >> shift_pins;
  // A remainder dropped by the shift would drift from the controller's
  // interval every interval, so only a whole multiple can be judged.
  assign interval_whole = ((interval_eff << shift_pins) == cfg_interval);

  // Limits in refreshes of the mode: the 1x figure times the mode factor.
  assign postpone_wide = {{(DEBT_W - DRA_LIMIT_W) {1'b0}}, cfg_postpone_limit};
  assign pullin_wide = {{(DEBT_W - DRA_LIMIT_W) {1'b0}}, cfg_pullin_limit};
  assign postpone_eff = postpone_wide << shift_pins;
  assign pullin_eff = pullin_wide << shift_pins;

  // A zero or truncated interval or a limit beyond the specification's cannot
  // be judged.
  assign new_valid = !mode_reserved && (cfg_postpone_limit <= DRA_LIMIT_MAX)
                     && (cfg_pullin_limit <= DRA_LIMIT_MAX) && (interval_eff != INTERVAL_ZERO)
                     && interval_whole;
  assign new_shift = shift_pins;
  assign new_d_hi = postpone_eff;
  assign new_d_lo = DEBT_ZERO - pullin_eff;
  assign config_evt = cfg_apply && !new_valid;

  always @(posedge clk) begin
    if (!rst_n) begin
      applied_reg         <= 1'b0;
      tracking_reg        <= 1'b0;
      cfg_bad_reg         <= 1'b0;
      cur_shift_reg       <= SHIFT_ZERO;
      cur_interval_m1_reg <= INTERVAL_ZERO;
      cur_lim_hi_reg      <= DEBT_ZERO;
      cur_lim_lo_reg      <= DEBT_ZERO;
    end else if (cfg_apply) begin
      applied_reg         <= 1'b1;
      tracking_reg        <= new_valid;
      cfg_bad_reg         <= !new_valid;
      cur_shift_reg       <= shift_pins;
      cur_interval_m1_reg <= interval_eff - INTERVAL_ONE;
      // One above the postponement limit: the counted debt may exceed the
      // controller's by one while its timer lags the auditor's.
      cur_lim_hi_reg      <= postpone_eff + DEBT_ONE;
      cur_lim_lo_reg      <= DEBT_ZERO - pullin_eff;
    end
  end

  assign applied         = applied_reg;
  assign tracking        = tracking_reg;
  assign cfg_bad         = cfg_bad_reg;
  assign cur_shift       = cur_shift_reg;
  assign cur_interval_m1 = cur_interval_m1_reg;
  assign cur_lim_hi      = cur_lim_hi_reg;
  assign cur_lim_lo      = cur_lim_lo_reg;

endmodule
