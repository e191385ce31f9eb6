// dcm_status: the cycle time stamp, per error class a pulse, a sticky flag and
// a saturating counter, report counters, first-error capture and the sticky
// consistency pin; clear_sticky clears all but the time stamp.
module dcm_status #(
    parameter BA_W  = 4,
    parameter TS_W  = 16,
    parameter CNT_W = 16
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             clear_sticky,
    input  wire [ BA_W-1:0] cmd_bank,
    input  wire             illegal_evt,
    input  wire             conflict_evt,
    input  wire             orphan_evt,
    input  wire             overflow_evt,
    input  wire             incomplete_evt,
    input  wire [ BA_W-1:0] incomplete_bank,
    input  wire             divergence_evt,
    input  wire [ BA_W-1:0] divergence_bank,
    input  wire             rpt_load,
    input  wire             rpt_abandoned,
    input  wire             unjudged_evt,
    output wire [ TS_W-1:0] ts_now,
    output wire [      4:0] err_pulse,
    output wire [      4:0] err_sticky,
    output wire [CNT_W-1:0] illegal_cmd_count,
    output wire [CNT_W-1:0] orphan_data_count,
    output wire [CNT_W-1:0] overflow_count,
    output wire [CNT_W-1:0] data_incomplete_count,
    output wire [CNT_W-1:0] divergence_count,
    output wire [CNT_W-1:0] completed_count,
    output wire [CNT_W-1:0] abandoned_count,
    output wire [CNT_W-1:0] unjudged_strobe_count,
    output wire             first_err_valid,
    output wire [      2:0] first_err_class,
    output wire [ BA_W-1:0] first_err_bank,
    output wire [ TS_W-1:0] first_err_ts,
    output wire             consistency_err,
    output wire [ BA_W-1:0] consistency_bank
);

  `include "dcm_defs.vh"

endmodule
