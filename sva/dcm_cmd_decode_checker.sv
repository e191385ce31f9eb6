// dcm_cmd_decode_checker: the decoder against the specification's truth table,
// bound into every dcm_cmd_decode. Exactly one command kind per cycle, DESELECT
// during device reset, and register-0 fields flagged reserved only for MR0.
module dcm_cmd_decode_checker #(
    parameter int BA_W  = 4,
    parameter int ROW_W = 16,
    parameter int COL_W = 10
) (
    input logic             clk,
    input logic             s_ddr_reset_n,
    input logic             s_ddr_cs_n,
    input logic             s_ddr_ras_n,
    input logic             s_ddr_cas_n,
    input logic             s_ddr_we_n,
    input logic [ BA_W-1:0] s_ddr_ba,
    input logic [ROW_W-1:0] s_ddr_addr,
    input logic             s_ddr_wrdata_en,
    input logic             s_ddr_rddata_valid,
    input logic             s_ddr_reset_n_s0_reg,
    input logic             s_ddr_cs_n_s0_reg,
    input logic             s_ddr_ras_n_s0_reg,
    input logic             s_ddr_cas_n_s0_reg,
    input logic             s_ddr_we_n_s0_reg,
    input logic [ BA_W-1:0] s_ddr_ba_s0_reg,
    input logic [ROW_W-1:0] s_ddr_addr_s0_reg,
    input logic             s_ddr_wrdata_en_s0_reg,
    input logic             s_ddr_rddata_valid_s0_reg,
    input logic             dev_reset,
    input logic [      3:0] cmd_kind,
    input logic [ BA_W-1:0] cmd_bank,
    input logic [ROW_W-1:0] cmd_row,
    input logic [COL_W-1:0] cmd_col,
    input logic             cmd_mr0,
    input logic [      2:0] cmd_mode_bl,
    input logic [      3:0] cmd_mode_rl,
    input logic [      3:0] cmd_mode_wl,
    input logic             cmd_mode_reserved,
    input logic             wr_strobe,
    input logic             rd_strobe
);

  `include "dcm_defs.vh"

  localparam int KINDS = 10;

  // Checker-only flop: $past is meaningful from the second edge on.
  /* verilator lint_off PROCASSINIT */
  logic past_valid_reg = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) past_valid_reg <= 1'b1;

  // One match bit per row of the truth table, written row by row from the
  // table rather than from the decoder's case statement.
  logic             cs_n;
  logic             ras_n;
  logic             cas_n;
  logic             we_n;
  logic             addr_pall;
  logic [KINDS-1:0] row_match;
  logic             fields_reserved;

  assign cs_n = s_ddr_cs_n_s0_reg;
  assign ras_n = s_ddr_ras_n_s0_reg;
  assign cas_n = s_ddr_cas_n_s0_reg;
  assign we_n = s_ddr_we_n_s0_reg;
  assign addr_pall = s_ddr_addr_s0_reg[ADDR_PALL_BIT];

  always_comb begin
    row_match                    = '0;
    row_match[CMD_DESELECT]      = cs_n;
    row_match[CMD_NOP]           = !cs_n && ras_n && cas_n && we_n;
    row_match[CMD_ACTIVATE]      = !cs_n && !ras_n && cas_n && we_n;
    row_match[CMD_READ]          = !cs_n && ras_n && !cas_n && we_n;
    row_match[CMD_WRITE]         = !cs_n && ras_n && !cas_n && !we_n;
    row_match[CMD_PRECHARGE]     = !cs_n && !ras_n && cas_n && !we_n && !addr_pall;
    row_match[CMD_PRECHARGE_ALL] = !cs_n && !ras_n && cas_n && !we_n && addr_pall;
    row_match[CMD_REFRESH]       = !cs_n && !ras_n && !cas_n && we_n;
    row_match[CMD_MODE_WRITE]    = !cs_n && !ras_n && !cas_n && !we_n;
    row_match[CMD_RESERVED]      = !cs_n && ras_n && cas_n && !we_n;
  end

  // Register-0 encodings: burst 1..4, read latency 2..15, write latency 1..15.
  assign fields_reserved = !(cmd_mode_bl inside {[BL_MIN : BL_MAX]}) || (cmd_mode_rl < RL_MIN)
                           || (cmd_mode_wl < WL_MIN);

  property p_table_complete;
    @(posedge clk) disable iff (!past_valid_reg) !dev_reset |-> $onehot(
        row_match
    );
  endproperty
  a_table_complete :
  assert property (p_table_complete)
  else
    $error(
        "control pins %b match %0d truth-table rows",
        {
          cs_n, ras_n, cas_n, we_n
        },
        $countones(
            row_match
        )
    );

  property p_kind_encoding;
    @(posedge clk) disable iff (!past_valid_reg) cmd_kind <= CMD_RESERVED;
  endproperty
  a_kind_encoding :
  assert property (p_kind_encoding)
  else $error("cmd_kind %0d is no command kind", cmd_kind);

  property p_kind_matches_table;
    @(posedge clk) disable iff (!past_valid_reg)
      (!dev_reset && (cmd_kind <= CMD_RESERVED)) |-> row_match[cmd_kind];
  endproperty
  a_kind_matches_table :
  assert property (p_kind_matches_table)
  else $error("cmd_kind %0d does not match the truth-table row %b", cmd_kind, row_match);

  property p_deselect_in_reset;
    @(posedge clk) disable iff (!past_valid_reg) dev_reset |-> (cmd_kind == CMD_DESELECT);
  endproperty
  a_deselect_in_reset :
  assert property (p_deselect_in_reset)
  else $error("cmd_kind %0d decoded during device reset", cmd_kind);

  property p_dev_reset_level;
    @(posedge clk) disable iff (!past_valid_reg) dev_reset == !s_ddr_reset_n_s0_reg;
  endproperty
  a_dev_reset_level :
  assert property (p_dev_reset_level)
  else $error("dev_reset does not follow the S0 s_ddr_reset_n");

  property p_s0_capture;
    @(posedge clk) disable iff (!past_valid_reg)
      {s_ddr_reset_n_s0_reg, s_ddr_cs_n_s0_reg, s_ddr_ras_n_s0_reg, s_ddr_cas_n_s0_reg,
       s_ddr_we_n_s0_reg, s_ddr_ba_s0_reg, s_ddr_addr_s0_reg, s_ddr_wrdata_en_s0_reg,
       s_ddr_rddata_valid_s0_reg} ==
      $past(
        {s_ddr_reset_n, s_ddr_cs_n, s_ddr_ras_n, s_ddr_cas_n, s_ddr_we_n, s_ddr_ba,
             s_ddr_addr, s_ddr_wrdata_en, s_ddr_rddata_valid}
    );
  endproperty
  a_s0_capture :
  assert property (p_s0_capture)
  else $error("an S0 register does not hold the pin sampled at the previous edge");

  property p_fields_from_s0;
    @(posedge clk) disable iff (!past_valid_reg)
      (cmd_bank == s_ddr_ba_s0_reg) && (cmd_row == s_ddr_addr_s0_reg)
      && (cmd_col == s_ddr_addr_s0_reg[COL_W-1:0])
      && ({cmd_mode_wl, cmd_mode_rl, cmd_mode_bl} == s_ddr_addr_s0_reg[MR_WL_LSB+LAT_W-1:0])
      && (wr_strobe == s_ddr_wrdata_en_s0_reg) && (rd_strobe == s_ddr_rddata_valid_s0_reg);
  endproperty
  a_fields_from_s0 :
  assert property (p_fields_from_s0)
  else $error("a decoded field or strobe differs from its S0 register");

  property p_mr0_select;
    @(posedge clk) disable iff (!past_valid_reg)
      cmd_mr0 == ((cmd_kind == CMD_MODE_WRITE) && (cmd_bank == '0));
  endproperty
  a_mr0_select :
  assert property (p_mr0_select)
  else $error("cmd_mr0 is not MODE_WRITE with ba 0");

  property p_reserved_only_mr0;
    @(posedge clk) disable iff (!past_valid_reg) cmd_mode_reserved |-> cmd_mr0;
  endproperty
  a_reserved_only_mr0 :
  assert property (p_reserved_only_mr0)
  else $error("cmd_mode_reserved without a register-0 mode write");

  property p_reserved_fields;
    @(posedge clk) disable iff (!past_valid_reg) cmd_mr0 |-> (cmd_mode_reserved == fields_reserved);
  endproperty
  a_reserved_fields :
  assert property (p_reserved_fields)
  else
    $error(
        "cmd_mode_reserved wrong for fields bl=%0d rl=%0d wl=%0d",
        cmd_mode_bl,
        cmd_mode_rl,
        cmd_mode_wl
    );

  property p_outputs_known;
    @(posedge clk) disable iff (!past_valid_reg) !$isunknown(
        $past(
            {
              s_ddr_reset_n,
              s_ddr_cs_n,
              s_ddr_ras_n,
              s_ddr_cas_n,
              s_ddr_we_n,
              s_ddr_ba,
              s_ddr_addr,
              s_ddr_wrdata_en,
              s_ddr_rddata_valid
            }
        )
    ) |-> !$isunknown(
        {dev_reset, cmd_kind, cmd_bank, cmd_row, cmd_mr0, cmd_mode_reserved, wr_strobe, rd_strobe}
    );
  endproperty
  a_outputs_known :
  assert property (p_outputs_known)
  else $error("X on a decoder output from known pins");

  // Reach: every command kind is decoded at least once in a full run.
  for (genvar kind = 0; kind < KINDS; kind++) begin : g_cover_kind
    c_kind :
    cover property (@(posedge clk) disable iff (!past_valid_reg) !dev_reset && (cmd_kind == kind));
  end
  c_reserved_mr0 :
  cover property (@(posedge clk) disable iff (!past_valid_reg) cmd_mode_reserved);

endmodule

bind dcm_cmd_decode dcm_cmd_decode_checker #(
    .BA_W (BA_W),
    .ROW_W(ROW_W),
    .COL_W(COL_W)
) u_dcm_cmd_decode_checker (.*);
