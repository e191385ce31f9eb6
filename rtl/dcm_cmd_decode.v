// dcm_cmd_decode: S0 input registers for every s_ddr_* pin and the command
// truth table applied to them. Produces one decoded command per cycle.
module dcm_cmd_decode #(
    parameter BA_W  = 4,
    parameter ROW_W = 16,
    parameter COL_W = 10
) (
    input  wire             clk,
    input  wire             s_ddr_reset_n,
    input  wire             s_ddr_cs_n,
    input  wire             s_ddr_ras_n,
    input  wire             s_ddr_cas_n,
    input  wire             s_ddr_we_n,
    input  wire [ BA_W-1:0] s_ddr_ba,
    input  wire [ROW_W-1:0] s_ddr_addr,
    input  wire             s_ddr_wrdata_en,
    input  wire             s_ddr_rddata_valid,
    output wire             dev_reset,
    output wire [      3:0] cmd_kind,
    output wire [ BA_W-1:0] cmd_bank,
    output wire [ROW_W-1:0] cmd_row,
    output wire [COL_W-1:0] cmd_col,
    output wire             cmd_mr0,
    output wire [      2:0] cmd_mode_bl,
    output wire [      3:0] cmd_mode_rl,
    output wire [      3:0] cmd_mode_wl,
    output wire             cmd_mode_reserved,
    output wire             wr_strobe,
    output wire             rd_strobe
);

  `include "dcm_defs.vh"

endmodule
