// dcs_cmd_in: the command pins through the shared decoder (S0 registers and
// the project's truth table) and the command flags the spacing rules use.
module dcs_cmd_in #(
    parameter BA_W  = 4,
    parameter ROW_W = 16
) (
    input  wire             clk,
    input  wire             s_ddr_reset_n,
    input  wire             s_ddr_cs_n,
    input  wire             s_ddr_ras_n,
    input  wire             s_ddr_cas_n,
    input  wire             s_ddr_we_n,
    input  wire [ BA_W-1:0] s_ddr_ba,
    input  wire [ROW_W-1:0] s_ddr_addr,
    output wire             dev_reset,
    output wire [      3:0] cmd_kind,
    output wire [ BA_W-1:0] cmd_bank,
    output wire             cmd_any,
    output wire             cmd_act,
    output wire             cmd_rd,
    output wire             cmd_wr,
    output wire             cmd_pre,
    output wire             cmd_pall,
    output wire             cmd_ref,
    output wire             cmd_mrw
);

  `include "dcm_defs.vh"
  `include "dcs_defs.vh"

  // The decoder's column, mode-field and strobe outputs carry nothing a
  // spacing rule needs; its data strobes are not tapped by this block.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [    ROW_W-1:0] dec_row;
  wire [DEC_COL_W-1:0] dec_col;
  wire                 dec_mr0;
  wire [     BL_W-1:0] dec_mode_bl;
  wire [    LAT_W-1:0] dec_mode_rl;
  wire [    LAT_W-1:0] dec_mode_wl;
  wire                 dec_mode_reserved;
  wire                 dec_wr_strobe;
  wire                 dec_rd_strobe;
  /* verilator lint_on UNUSEDSIGNAL */

  // The spacing checker taps the command pins only: the decoder's strobe
  // inputs are held low so its S0 strobe flops stay constant.
  wire                 no_strobe;
  assign no_strobe = 1'b0;

  dcm_cmd_decode #(
      .BA_W (BA_W),
      .ROW_W(ROW_W),
      .COL_W(DEC_COL_W)
  ) u_decode (
      .clk               (clk),
      .s_ddr_reset_n     (s_ddr_reset_n),
      .s_ddr_cs_n        (s_ddr_cs_n),
      .s_ddr_ras_n       (s_ddr_ras_n),
      .s_ddr_cas_n       (s_ddr_cas_n),
      .s_ddr_we_n        (s_ddr_we_n),
      .s_ddr_ba          (s_ddr_ba),
      .s_ddr_addr        (s_ddr_addr),
      .s_ddr_wrdata_en   (no_strobe),
      .s_ddr_rddata_valid(no_strobe),
      .dev_reset         (dev_reset),
      .cmd_kind          (cmd_kind),
      .cmd_bank          (cmd_bank),
      .cmd_row           (dec_row),
      .cmd_col           (dec_col),
      .cmd_mr0           (dec_mr0),
      .cmd_mode_bl       (dec_mode_bl),
      .cmd_mode_rl       (dec_mode_rl),
      .cmd_mode_wl       (dec_mode_wl),
      .cmd_mode_reserved (dec_mode_reserved),
      .wr_strobe         (dec_wr_strobe),
      .rd_strobe         (dec_rd_strobe)
  );

  // DESELECT and NOP are no command for any rule; RESERVED is one.
  assign cmd_any  = (cmd_kind != CMD_DESELECT) && (cmd_kind != CMD_NOP);
  assign cmd_act  = (cmd_kind == CMD_ACTIVATE);
  assign cmd_rd   = (cmd_kind == CMD_READ);
  assign cmd_wr   = (cmd_kind == CMD_WRITE);
  assign cmd_pre  = (cmd_kind == CMD_PRECHARGE);
  assign cmd_pall = (cmd_kind == CMD_PRECHARGE_ALL);
  assign cmd_ref  = (cmd_kind == CMD_REFRESH);
  assign cmd_mrw  = (cmd_kind == CMD_MODE_WRITE);

endmodule
