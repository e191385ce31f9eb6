// Shared constants of ddr_cmd_monitor: command kinds, bank states, resolutions,
// reason codes, error classes and fixed field widths. Included inside the body
// of every unit, so each module gets its own copy of these localparams.

// Each unit uses a few of these constants; the rest are unused there by design.
/* verilator lint_off UNUSEDPARAM */

// Command kinds produced by the decoder (see the specification's truth table).
localparam CMD_W = 4;
localparam CMD_DESELECT = 4'd0;
localparam CMD_NOP = 4'd1;
localparam CMD_ACTIVATE = 4'd2;
localparam CMD_READ = 4'd3;
localparam CMD_WRITE = 4'd4;
localparam CMD_PRECHARGE = 4'd5;
localparam CMD_PRECHARGE_ALL = 4'd6;
localparam CMD_REFRESH = 4'd7;
localparam CMD_MODE_WRITE = 4'd8;
localparam CMD_RESERVED = 4'd9;

// Address bit that turns PRECHARGE into PRECHARGE-ALL.
localparam ADDR_PALL_BIT = 10;

// Mode register 0 fields on the address pins during MODE-WRITE with ba == 0.
localparam MR_BL_LSB = 0;
localparam MR_RL_LSB = 3;
localparam MR_WL_LSB = 7;

// Burst-length code: 1..4 give 2, 4, 8, 16 beats (1, 2, 4, 8 data cycles).
localparam BL_W = 3;
localparam BL_MIN = 3'd1;
localparam BL_MAX = 3'd4;
localparam BL_NONE = 3'd0;

// Latencies in cycles, column command on the pins to first data on the pins.
localparam LAT_W = 4;
localparam RL_MIN = 4'd2;
localparam WL_MIN = 4'd1;
localparam LAT_MAX = 4'd15;

// Window offsets: start up to LAT_MAX-1, end up to LAT_MAX+8-2.
localparam WIN_W = 5;
localparam DCYC_W = 4;

// Strobe cycles not judged after the mode leaves UNKNOWN or after a reset:
// the longest latency plus the longest data phase.
localparam BLIND_CYCLES = 5'd23;
localparam BLIND_W = 5;

// Direction of a column command.
localparam DIR_READ = 1'b0;
localparam DIR_WRITE = 1'b1;

// Bank states.
localparam BS_W = 2;
localparam BS_UNKNOWN = 2'd0;
localparam BS_CLOSED = 2'd1;
localparam BS_OPEN = 2'd2;

// Resolution of a derived value (row, burst length and latencies).
localparam RES_W = 2;
localparam RES_UNKNOWN = 2'd0;
localparam RES_KNOWN = 2'd1;
localparam RES_CONFIG = 2'd2;

// Slot life in the pending queue.
localparam LIFE_W = 2;
localparam LIFE_FREE = 2'd0;
localparam LIFE_LIVE = 2'd1;
localparam LIFE_DONE = 2'd2;
localparam LIFE_ABANDONED = 2'd3;

// Report outcome and reason codes.
localparam OUTCOME_COMPLETE = 1'b0;
localparam OUTCOME_ABANDONED = 1'b1;
localparam REASON_W = 4;
localparam REASON_NONE = 4'd0;
localparam REASON_PRECHARGE = 4'd1;
localparam REASON_PRECHARGE_ALL = 4'd2;
localparam REASON_DEVICE_RESET = 4'd3;
localparam REASON_ILLEGAL_CMD = 4'd4;
localparam REASON_CLOSED_BANK = 4'd5;
localparam REASON_DATA_CONFLICT = 4'd6;
localparam REASON_DATA_INCOMPLETE = 4'd7;
localparam REASON_UNFRAMED = 4'd8;

// Error classes: bit index in err_pulse / err_sticky and first_err_class code.
// In one cycle the lowest index wins the first-error capture.
localparam ERR_CLASSES = 5;
localparam ERR_CLASS_W = 3;
localparam ERR_ILLEGAL_CMD = 0;
localparam ERR_ORPHAN_DATA = 1;
localparam ERR_OVERFLOW = 2;
localparam ERR_DATA_INCOMPLETE = 3;
localparam ERR_DIVERGENCE = 4;
/* verilator lint_on UNUSEDPARAM */
