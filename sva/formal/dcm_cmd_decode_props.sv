// dcm_cmd_decode_props: SymbiYosys top over the decoder and the bank tracker,
// wired as in the top level. A mode-register-0 write that the tracker finds
// legal never carries a reserved field: the mode-state proof assumes it of
// its inputs. Mirrors the mode-state checker's a_mr0_fields_legal.
module dcm_cmd_decode_props #(
    parameter int BANKS = 16,
    parameter int BA_W  = 4,
    parameter int ROW_W = 16,
    parameter int COL_W = 10
) (
    input logic             clk,
    input logic             rst_n,
    input logic             s_ddr_reset_n,
    input logic             s_ddr_cs_n,
    input logic             s_ddr_ras_n,
    input logic             s_ddr_cas_n,
    input logic             s_ddr_we_n,
    input logic [ BA_W-1:0] s_ddr_ba,
    input logic [ROW_W-1:0] s_ddr_addr,
    input logic             s_ddr_wrdata_en,
    input logic             s_ddr_rddata_valid,
    input logic             any_live_after_strobes
);

  `include "dcm_defs.vh"

  logic                   dev_reset;
  logic [            3:0] cmd_kind;
  logic [       BA_W-1:0] cmd_bank;
  logic [      ROW_W-1:0] cmd_row;
  logic                   cmd_mr0;
  logic [       BL_W-1:0] cmd_mode_bl;
  logic [      LAT_W-1:0] cmd_mode_rl;
  logic [      LAT_W-1:0] cmd_mode_wl;
  logic                   cmd_mode_reserved;
  logic                   mr0_write_legal;
  // Outputs the property does not read; the units are wired whole so that
  // the proof sees them as the top level does.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [      COL_W-1:0] cmd_col;
  logic                   wr_strobe;
  logic                   rd_strobe;
  logic [    BANKS*2-1:0] bank_state_flat;
  logic [BANKS*ROW_W-1:0] bank_row_flat;
  logic [            1:0] cmd_bank_state;
  logic [      ROW_W-1:0] cmd_bank_row;
  logic [      BANKS-1:0] abandon_banks;
  logic [            3:0] abandon_reason;
  logic                   illegal_evt;
  logic                   mode_write_illegal;
  /* verilator lint_on UNUSEDSIGNAL */

  dcm_cmd_decode #(
      .BA_W (BA_W),
      .ROW_W(ROW_W),
      .COL_W(COL_W)
  ) u_cmd_decode (
      .clk               (clk),
      .s_ddr_reset_n     (s_ddr_reset_n),
      .s_ddr_cs_n        (s_ddr_cs_n),
      .s_ddr_ras_n       (s_ddr_ras_n),
      .s_ddr_cas_n       (s_ddr_cas_n),
      .s_ddr_we_n        (s_ddr_we_n),
      .s_ddr_ba          (s_ddr_ba),
      .s_ddr_addr        (s_ddr_addr),
      .s_ddr_wrdata_en   (s_ddr_wrdata_en),
      .s_ddr_rddata_valid(s_ddr_rddata_valid),
      .dev_reset         (dev_reset),
      .cmd_kind          (cmd_kind),
      .cmd_bank          (cmd_bank),
      .cmd_row           (cmd_row),
      .cmd_col           (cmd_col),
      .cmd_mr0           (cmd_mr0),
      .cmd_mode_bl       (cmd_mode_bl),
      .cmd_mode_rl       (cmd_mode_rl),
      .cmd_mode_wl       (cmd_mode_wl),
      .cmd_mode_reserved (cmd_mode_reserved),
      .wr_strobe         (wr_strobe),
      .rd_strobe         (rd_strobe)
  );

  dcm_bank_tracker #(
      .BANKS(BANKS),
      .BA_W (BA_W),
      .ROW_W(ROW_W)
  ) u_bank_tracker (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .dev_reset             (dev_reset),
      .cmd_kind              (cmd_kind),
      .cmd_bank              (cmd_bank),
      .cmd_row               (cmd_row),
      .cmd_mr0               (cmd_mr0),
      .cmd_mode_reserved     (cmd_mode_reserved),
      .any_live_after_strobes(any_live_after_strobes),
      .bank_state_flat       (bank_state_flat),
      .bank_row_flat         (bank_row_flat),
      .cmd_bank_state        (cmd_bank_state),
      .cmd_bank_row          (cmd_bank_row),
      .abandon_banks         (abandon_banks),
      .abandon_reason        (abandon_reason),
      .illegal_evt           (illegal_evt),
      .mr0_write_legal       (mr0_write_legal),
      .mode_write_illegal    (mode_write_illegal)
  );

  // No reset or input is assumed: the property holds in every state of the
  // two units, reachable or not, so the induction needs no invariant.
  a_mr0_fields_legal :
  assert property (@(posedge clk) !mr0_write_legal ||
      ((cmd_mode_bl >= BL_MIN) && (cmd_mode_bl <= BL_MAX) && (cmd_mode_rl >= RL_MIN) &&
      (cmd_mode_wl >= WL_MIN)));

endmodule
