// dcm_report: picks one finished transaction per cycle (the one completing now
// first, else the oldest finished slot) and registers it onto m_txn_* under
// valid/ready; tells the queue which slot it captured.
module dcm_report #(
    parameter PEND_DEPTH = 8,
    parameter BA_W       = 4,
    parameter ROW_W      = 16,
    parameter COL_W      = 10,
    parameter TS_W       = 16
) (
    input  wire                             clk,
    input  wire                             rst_n,
    input  wire [                 TS_W-1:0] ts_now,
    input  wire [         PEND_DEPTH*2-1:0] slot_life_flat,
    input  wire [         PEND_DEPTH*4-1:0] slot_reason_flat,
    input  wire [           PEND_DEPTH-1:0] slot_dir,
    input  wire [      PEND_DEPTH*BA_W-1:0] slot_bank_flat,
    input  wire [     PEND_DEPTH*ROW_W-1:0] slot_row_flat,
    input  wire [         PEND_DEPTH*2-1:0] slot_row_res_flat,
    input  wire [     PEND_DEPTH*COL_W-1:0] slot_col_flat,
    input  wire [         PEND_DEPTH*3-1:0] slot_bl_flat,
    input  wire [         PEND_DEPTH*2-1:0] slot_burst_res_flat,
    input  wire [      PEND_DEPTH*TS_W-1:0] slot_issue_ts_flat,
    input  wire [      PEND_DEPTH*TS_W-1:0] slot_end_ts_flat,
    input  wire [PEND_DEPTH*PEND_DEPTH-1:0] slot_older_flat,
    input  wire [           PEND_DEPTH-1:0] slot_complete,
    output wire                             m_txn_valid,
    input  wire                             m_txn_ready,
    output wire                             m_txn_outcome,
    output wire [                      3:0] m_txn_reason,
    output wire                             m_txn_dir,
    output wire [                 BA_W-1:0] m_txn_bank,
    output wire [                ROW_W-1:0] m_txn_row,
    output wire [                      1:0] m_txn_row_flag,
    output wire [                COL_W-1:0] m_txn_col,
    output wire [                      2:0] m_txn_burst_len,
    output wire [                      1:0] m_txn_burst_flag,
    output wire [                 TS_W-1:0] m_txn_issue_ts,
    output wire [                 TS_W-1:0] m_txn_end_ts,
    output wire [           PEND_DEPTH-1:0] slot_release,
    output wire                             rpt_load,
    output wire                             rpt_abandoned
);

  `include "dcm_defs.vh"

endmodule
