// Shared constants of ddr_frame_addr_seq: tapped-field encodings (those of the
// monitor's report port), address maps, error classes and fixed widths.
// Included inside the body of every unit, so each module gets its own copy.

// Each unit uses a few of these constants; the rest are unused there by design.
/* verilator lint_off UNUSEDPARAM */

// Report outcome and direction, as on the monitor's report port.
localparam OUTCOME_COMPLETE = 1'b0;
localparam OUTCOME_ABANDONED = 1'b1;
localparam DIR_READ = 1'b0;
localparam DIR_WRITE = 1'b1;

// Resolution of a tapped row or burst length.
localparam RES_W = 2;
localparam RES_UNKNOWN = 2'd0;
localparam RES_KNOWN = 2'd1;
localparam RES_CONFIG = 2'd2;

// Burst-length code: 1..4 give 2, 4, 8, 16 beats; other codes are no length.
localparam BL_W = 3;
localparam BL_MIN = 3'd1;
localparam BL_MAX = 3'd4;
localparam REASON_W = 4;
// The one abandon reason that is no hole: the monitor did not frame the data.
localparam REASON_UNFRAMED = 4'd8;

// A code's burst is 2**code beats: the longest spans BEAT_BITS low address
// bits, and its beat count needs one bit more.
localparam BEAT_BITS = BL_MAX;
localparam STEP_W = BEAT_BITS + 1;

// Address maps: how bank, row and column form the linear beat address.
localparam MAP_ROW_BANK_COL = 1'b0;
localparam MAP_BANK_ROW_COL = 1'b1;

// Error classes: bit index in err_pulse / err_sticky and first_err_class code.
// In one cycle the lowest code wins the first-error capture; UNPLACED is
// counted, not judged, and never captured.
localparam ERR_CLASSES = 6;
localparam ERR_JUDGED = 5;
localparam ERR_CLASS_W = 3;
localparam ERR_CONFIG = 0;
localparam ERR_JUMP = 1;
localparam ERR_SHORT_FRAME = 2;
localparam ERR_LOST = 3;
localparam ERR_BURST = 4;
localparam ERR_UNPLACED = 5;

// Width of a stream index on the status outputs (up to 8 streams).
localparam STREAM_IDX_W = 3;
localparam STREAMS_MAX = 8;
/* verilator lint_on UNUSEDPARAM */
