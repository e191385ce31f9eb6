// dcm_pend_queue: PEND_DEPTH transaction slots in flops. Allocates column
// commands in issue order, snapshots their fields, keeps each slot's life and
// age order, applies abandonment and counts overflow.
module dcm_pend_queue #(
    parameter PEND_DEPTH = 8,
    parameter BANKS      = 16,
    parameter BA_W       = 4,
    parameter ROW_W      = 16,
    parameter COL_W      = 10,
    parameter TS_W       = 16,
    parameter OCC_W      = 4
) (
    input  wire                             clk,
    input  wire                             rst_n,
    input  wire                             dev_reset,
    input  wire [                 TS_W-1:0] ts_now,
    input  wire [                      3:0] cmd_kind,
    input  wire [                 BA_W-1:0] cmd_bank,
    input  wire [                COL_W-1:0] cmd_col,
    input  wire [                      1:0] cmd_bank_state,
    input  wire [                ROW_W-1:0] cmd_bank_row,
    input  wire [                      1:0] mode_res,
    input  wire [                      2:0] mode_bl,
    input  wire [                      3:0] mode_rl,
    input  wire [                      3:0] mode_wl,
    input  wire [                BANKS-1:0] abandon_banks,
    input  wire [                      3:0] abandon_reason,
    input  wire [           PEND_DEPTH-1:0] slot_complete,
    input  wire [           PEND_DEPTH-1:0] slot_incomplete,
    input  wire                             col_overlap,
    input  wire [           PEND_DEPTH-1:0] slot_release,
    output wire [         PEND_DEPTH*2-1:0] slot_life_flat,
    output wire [         PEND_DEPTH*4-1:0] slot_reason_flat,
    output wire [           PEND_DEPTH-1:0] slot_dir,
    output wire [      PEND_DEPTH*BA_W-1:0] slot_bank_flat,
    output wire [     PEND_DEPTH*ROW_W-1:0] slot_row_flat,
    output wire [         PEND_DEPTH*2-1:0] slot_row_res_flat,
    output wire [     PEND_DEPTH*COL_W-1:0] slot_col_flat,
    output wire [         PEND_DEPTH*3-1:0] slot_bl_flat,
    output wire [         PEND_DEPTH*2-1:0] slot_burst_res_flat,
    output wire [      PEND_DEPTH*TS_W-1:0] slot_issue_ts_flat,
    output wire [      PEND_DEPTH*TS_W-1:0] slot_end_ts_flat,
    output wire [PEND_DEPTH*PEND_DEPTH-1:0] slot_older_flat,
    output wire [           PEND_DEPTH-1:0] slot_live,
    output wire [           PEND_DEPTH-1:0] alloc_live,
    output wire [                      3:0] col_lat,
    output wire [                      3:0] col_cycles,
    output wire                             any_live_after_strobes,
    output wire                             any_live_next,
    output wire [                OCC_W-1:0] occupancy,
    output wire                             overflow_evt,
    output wire                             conflict_evt,
    output wire                             incomplete_evt,
    output wire [                 BA_W-1:0] incomplete_bank
);

  `include "dcm_defs.vh"

endmodule
