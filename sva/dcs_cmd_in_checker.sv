// dcs_cmd_in_checker: the command flags against the pins of the last edge by
// the specification's truth table, bound into every dcs_cmd_in. At most one
// flag per cycle, no command during device reset, no unknown flag from known pins.
module dcs_cmd_in_checker #(
    parameter int BA_W  = 4,
    parameter int ROW_W = 16
) (
    input logic             clk,
    input logic             s_ddr_reset_n,
    input logic             s_ddr_cs_n,
    input logic             s_ddr_ras_n,
    input logic             s_ddr_cas_n,
    input logic             s_ddr_we_n,
    input logic [ BA_W-1:0] s_ddr_ba,
    input logic [ROW_W-1:0] s_ddr_addr,
    input logic             dev_reset,
    input logic [      3:0] cmd_kind,
    input logic [ BA_W-1:0] cmd_bank,
    input logic             cmd_any,
    input logic             cmd_act,
    input logic             cmd_rd,
    input logic             cmd_wr,
    input logic             cmd_pre,
    input logic             cmd_pall,
    input logic             cmd_ref,
    input logic             cmd_mrw
);

  `include "dcm_defs.vh"

  // Checker-only flop: the S0 registers hold pins from the second edge on.
  /* verilator lint_off PROCASSINIT */
  logic past_valid_reg = 1'b0;
  /* verilator lint_on PROCASSINIT */
  always_ff @(posedge clk) past_valid_reg <= 1'b1;

  logic [6:0] kind_flags;
  assign kind_flags = {cmd_mrw, cmd_ref, cmd_pall, cmd_pre, cmd_wr, cmd_rd, cmd_act};

  // The pins of the last edge, through the specification's truth table, not
  // through the decoder's kind: {cs_n, ras_n, cas_n, we_n} per command.
  localparam logic [3:0] PINS_NOP = 4'b0111;
  localparam logic [3:0] PINS_ACTIVATE = 4'b0011;
  localparam logic [3:0] PINS_READ = 4'b0101;
  localparam logic [3:0] PINS_WRITE = 4'b0100;
  localparam logic [3:0] PINS_PRECHARGE = 4'b0010;
  localparam logic [3:0] PINS_REFRESH = 4'b0001;
  localparam logic [3:0] PINS_MODE_WRITE = 4'b0000;
  logic            past_reset_n;
  logic [     3:0] past_ctl;
  logic            past_pall_bit;
  logic [BA_W-1:0] past_ba;
  always_ff @(posedge clk) begin
    past_reset_n  <= s_ddr_reset_n;
    past_ctl      <= {s_ddr_cs_n, s_ddr_ras_n, s_ddr_cas_n, s_ddr_we_n};
    past_pall_bit <= s_ddr_addr[ADDR_PALL_BIT];
    past_ba       <= s_ddr_ba;
  end

  logic [6:0] pin_flags;
  logic       pin_any;
  always_comb begin
    pin_flags = '0;
    pin_any   = 1'b0;
    if (past_reset_n) begin
      // Most significant first, as in kind_flags.
      pin_flags = {
        past_ctl == PINS_MODE_WRITE,
        past_ctl == PINS_REFRESH,
        (past_ctl == PINS_PRECHARGE) && past_pall_bit,
        (past_ctl == PINS_PRECHARGE) && !past_pall_bit,
        past_ctl == PINS_WRITE,
        past_ctl == PINS_READ,
        past_ctl == PINS_ACTIVATE
      };
      // Chip select low and not NOP: one of the seven above or RESERVED.
      pin_any = !past_ctl[3] && (past_ctl != PINS_NOP);
    end
  end

  a_flags_from_pins :
  assert property (@(posedge clk) disable iff (!past_valid_reg)
      (kind_flags == pin_flags) && (cmd_any == pin_any))
  else
    $error(
        "dcs_cmd_in: flags %b any %b, pins %b give %b any %b",
        kind_flags,
        cmd_any,
        past_ctl,
        pin_flags,
        pin_any
    );

  a_one_flag :
  assert property (@(posedge clk) disable iff (!past_valid_reg) $onehot0(kind_flags))
  else $error("dcs_cmd_in: several command flags %b", kind_flags);

  a_flag_is_command :
  assert property (@(posedge clk) disable iff (!past_valid_reg) (|kind_flags) |-> cmd_any)
  else $error("dcs_cmd_in: a command flag without cmd_any");

  a_no_command_in_reset :
  assert property (@(posedge clk) disable iff (!past_valid_reg) dev_reset |-> !cmd_any)
  else $error("dcs_cmd_in: command kind %0d during device reset", cmd_kind);

  a_bank_from_pins :
  assert property (@(posedge clk) disable iff (!past_valid_reg) cmd_bank == past_ba)
  else $error("dcs_cmd_in: cmd_bank %0d is not the ba sampled at the last edge", cmd_bank);

  // Meaningful in a four-state simulator or on a netlist; Verilator is
  // two-state and cannot produce an unknown value here.
  a_outputs_known :
  assert property (@(posedge clk) disable iff (!past_valid_reg) !$isunknown(
      $past({s_ddr_reset_n, s_ddr_cs_n, s_ddr_ras_n, s_ddr_cas_n, s_ddr_we_n, s_ddr_ba, s_ddr_addr})
  ) |-> !$isunknown(
      {dev_reset, cmd_kind, cmd_any, kind_flags}
  ))
  else $error("dcs_cmd_in: unknown command flag from known pins");

  c_reserved :
  cover property (@(posedge clk) disable iff (!past_valid_reg) cmd_kind == CMD_RESERVED);
  c_pall :
  cover property (@(posedge clk) disable iff (!past_valid_reg) cmd_pall);

endmodule

bind dcs_cmd_in dcs_cmd_in_checker #(
    .BA_W (BA_W),
    .ROW_W(ROW_W)
) u_dcs_cmd_in_checker (.*);
