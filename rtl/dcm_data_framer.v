// dcm_data_framer: one data window per live slot (start countdown, cycles
// remaining), beat counting and completion, missed beats, orphan strobes, the
// blind interval, and the overlap verdict for this cycle's column command.
module dcm_data_framer #(
    parameter PEND_DEPTH = 8
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  dev_reset,
    input  wire                  wr_strobe,
    input  wire                  rd_strobe,
    input  wire [           1:0] mode_res,
    input  wire [PEND_DEPTH-1:0] slot_live,
    input  wire [PEND_DEPTH-1:0] slot_dir,
    input  wire [PEND_DEPTH-1:0] alloc_live,
    input  wire [           3:0] col_lat,
    input  wire [           3:0] col_cycles,
    output wire [PEND_DEPTH-1:0] slot_complete,
    output wire [PEND_DEPTH-1:0] slot_incomplete,
    output wire                  col_overlap,
    output wire                  orphan_evt,
    output wire                  unjudged_evt
);

  `include "dcm_defs.vh"

endmodule
