// dcm_bank_tracker: the event route. Per bank UNKNOWN / CLOSED / OPEN with the
// open row, the legality verdict of each command against that state, and the
// set of banks whose live transactions a command abandons.
module dcm_bank_tracker #(
    parameter BANKS = 16,
    parameter BA_W  = 4,
    parameter ROW_W = 16
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   dev_reset,
    input  wire [            3:0] cmd_kind,
    input  wire [       BA_W-1:0] cmd_bank,
    input  wire [      ROW_W-1:0] cmd_row,
    input  wire                   cmd_mr0,
    input  wire                   cmd_mode_reserved,
    input  wire                   any_live_after_strobes,
    output wire [    BANKS*2-1:0] bank_state_flat,
    output wire [BANKS*ROW_W-1:0] bank_row_flat,
    output wire [            1:0] cmd_bank_state,
    output wire [      ROW_W-1:0] cmd_bank_row,
    output wire [      BANKS-1:0] abandon_banks,
    output wire [            3:0] abandon_reason,
    output wire                   illegal_evt,
    output wire                   mr0_write_legal,
    output wire                   mode_write_illegal
);

  `include "dcm_defs.vh"

endmodule
