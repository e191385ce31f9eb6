// Shared constants of ddr_cmd_spacing: rule codes, error classes and fixed
// widths. Included inside the body of every dcs unit. Command-kind codes are
// the decoder's, from dcm_defs.vh; only the kind width is repeated here.

// Each unit uses a few of these constants; the rest are unused there by design.
/* verilator lint_off UNUSEDPARAM */

// Width of a command kind as the shared decoder produces it.
localparam KIND_W = 4;

// Rules: bit index in every rule mask, the figure's slot in cfg_figures and
// min_spacing, and the error-class code of the rule.
localparam RULES = 15;
localparam RULE_RCD = 0;
localparam RULE_RP = 1;
localparam RULE_RAS = 2;
localparam RULE_RC = 3;
localparam RULE_RRD = 4;
localparam RULE_FAW = 5;
localparam RULE_CCD = 6;
localparam RULE_RTW = 7;
localparam RULE_WTR = 8;
localparam RULE_WR = 9;
localparam RULE_RTP = 10;
localparam RULE_RFC = 11;
localparam RULE_MRD = 12;
localparam RULE_MOD = 13;
localparam RULE_XPR = 14;

// Error classes: the fifteen rules at their rule code, then the violation
// FIFO's overflow. In one cycle the lowest code wins the first-error capture.
localparam CLASSES = 16;
localparam CLASS_W = 4;
localparam CLASS_OVERFLOW = 15;

// Activates held for the four-activate window.
localparam FAW_ACTS = 4;

// Column width of the shared decoder. No rule uses the column, so it is the
// monitor's width, which every supported ROW_W holds.
localparam DEC_COL_W = 10;
/* verilator lint_on UNUSEDPARAM */
