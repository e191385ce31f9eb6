// dcm_consistency: the transaction route. Derives "bank open, with which row"
// from the live slots alone and compares it with the bank tracker every cycle.
module dcm_consistency #(
    parameter PEND_DEPTH = 8,
    parameter BANKS      = 16,
    parameter BA_W       = 4,
    parameter ROW_W      = 16
) (
    input  wire [      PEND_DEPTH-1:0] slot_live,
    input  wire [ PEND_DEPTH*BA_W-1:0] slot_bank_flat,
    input  wire [PEND_DEPTH*ROW_W-1:0] slot_row_flat,
    input  wire [    PEND_DEPTH*2-1:0] slot_row_res_flat,
    input  wire [         BANKS*2-1:0] bank_state_flat,
    input  wire [     BANKS*ROW_W-1:0] bank_row_flat,
    output wire                        divergence_evt,
    output wire [            BA_W-1:0] divergence_bank
);

  `include "dcm_defs.vh"

endmodule
