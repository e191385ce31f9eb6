// Shared constants of ddr_refresh_auditor: error classes, fine-granularity
// modes and fixed field widths. Included inside the body of every dra unit;
// command kinds and bank states are the monitor's, from dcm_defs.vh.

`include "dcm_defs.vh"

// Each unit uses a few of these constants; the rest are unused there by design.
/* verilator lint_off UNUSEDPARAM */

// Error classes: bit index in err_pulse / err_sticky and first_err_class code.
// In one cycle the lowest code wins the first-error capture.
localparam DRA_ERR_CLASSES = 4;
localparam DRA_ERR_CLASS_W = 2;
localparam DRA_ERR_OVERDUE = 0;
localparam DRA_ERR_EXCESS = 1;
localparam DRA_ERR_BANK_OPEN = 2;
localparam DRA_ERR_CONFIG = 3;

// Fine-granularity mode codes on cfg_fgr_mode; the code is also the shift
// that divides the interval and multiplies both limits.
localparam DRA_FGR_W = 2;
localparam DRA_FGR_1X = 2'd0;
localparam DRA_FGR_2X = 2'd1;
localparam DRA_FGR_4X = 2'd2;
localparam DRA_FGR_RESERVED = 2'd3;
localparam DRA_SHIFT_W = 2;
// Largest shift (4x): a mode change scales a debt by at most 1 << DRA_SHIFT_MAX.
localparam DRA_SHIFT_MAX = 2;
localparam integer DRA_FACTOR_MAX = 1 << DRA_SHIFT_MAX;

// Postponement and pull-in limits, in 1x refreshes.
localparam DRA_LIMIT_W = 4;
localparam DRA_LIMIT_MAX = 4'd8;

// Range of every debt value: the largest limit in the largest mode, one more
// below for a report of EXCESS, and two more above, for the timer phase and a
// report of OVERDUE.
localparam integer DRA_LIMIT_MAX_REFRESHES = DRA_LIMIT_MAX * DRA_FACTOR_MAX;
localparam integer DRA_DEBT_MIN = -DRA_LIMIT_MAX_REFRESHES - 1;
localparam integer DRA_DEBT_MAX = DRA_LIMIT_MAX_REFRESHES + 2;

// Column width of the shared decoder. The auditor drops the column, so it is
// the monitor's width, which every supported ROW_W holds.
localparam DRA_DEC_COL_W = 10;
/* verilator lint_on UNUSEDPARAM */
