// dra_cmd_in_checker: the auditor's command flags against the truth table on
// the pins of the previous edge. At most one flag per cycle, none during
// device reset, the bank from the S0 register, and known outputs.
module dra_cmd_in_checker #(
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
    // Only addr[10] (PRECHARGE-ALL) matters to the auditor's flags.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [ROW_W-1:0] s_ddr_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic             dev_reset,
    input logic [ BA_W-1:0] cmd_bank,
    input logic             cmd_act,
    input logic             cmd_pre,
    input logic             cmd_pall,
    input logic             cmd_ref
);

  // Checker-only flop: the pins of the previous edge exist from the second
  // edge on (the S0 registers are not reset).
  /* verilator lint_off PROCASSINIT */
  logic            past_valid_reg = 1'b0;
  /* verilator lint_on PROCASSINIT */

  logic            past_reset_n;
  logic [     3:0] past_ctl;
  logic            past_pall_bit;
  logic [BA_W-1:0] past_ba;

  always_ff @(posedge clk) begin
    past_valid_reg <= 1'b1;
    past_reset_n   <= s_ddr_reset_n;
    past_ctl       <= {s_ddr_cs_n, s_ddr_ras_n, s_ddr_cas_n, s_ddr_we_n};
    past_pall_bit  <= s_ddr_addr[10];
    past_ba        <= s_ddr_ba;
  end

  // The truth table's rows for the four kinds the auditor acts on.
  wire expect_act = past_reset_n && (past_ctl == 4'b0011);
  wire expect_pre = past_reset_n && (past_ctl == 4'b0010) && !past_pall_bit;
  wire expect_pall = past_reset_n && (past_ctl == 4'b0010) && past_pall_bit;
  wire expect_ref = past_reset_n && (past_ctl == 4'b0001);

  a_flags_exclusive :
  assert property (@(posedge clk) disable iff (!past_valid_reg) $onehot0(
      {cmd_act, cmd_pre, cmd_pall, cmd_ref}
  ))
  else $error("dra_cmd_in: several command flags in one cycle");

  a_no_flag_in_device_reset :
  assert property (@(posedge clk) disable iff (!past_valid_reg)
      dev_reset |-> !(cmd_act || cmd_pre || cmd_pall || cmd_ref))
  else $error("dra_cmd_in: a command flag during device reset");

  a_dev_reset_from_pin :
  assert property (@(posedge clk) disable iff (!past_valid_reg) dev_reset == !past_reset_n)
  else $error("dra_cmd_in: dev_reset does not follow the pin of the previous edge");

  a_flags_match_table :
  assert property (@(posedge clk) disable iff (!past_valid_reg)
      {cmd_act, cmd_pre, cmd_pall, cmd_ref} == {expect_act, expect_pre, expect_pall, expect_ref})
  else
    $error(
        "dra_cmd_in: flags %b for pins %b (pall bit %b)",
        {
          cmd_act, cmd_pre, cmd_pall, cmd_ref
        },
        past_ctl,
        past_pall_bit
    );

  a_bank_from_pin :
  assert property (@(posedge clk) disable iff (!past_valid_reg) cmd_bank == past_ba)
  else $error("dra_cmd_in: cmd_bank %0d, pin was %0d", cmd_bank, past_ba);

  // Meaningful in a four-state simulator or on a netlist.
  a_outputs_known :
  assert property (@(posedge clk) disable iff (!past_valid_reg) !$isunknown(
      {past_reset_n, past_ctl, past_pall_bit}
  ) |-> !$isunknown(
      {dev_reset, cmd_act, cmd_pre, cmd_pall, cmd_ref}
  ))
  else $error("dra_cmd_in: unknown command flag from known pins");

  c_act :
  cover property (@(posedge clk) disable iff (!past_valid_reg) cmd_act);
  c_pre :
  cover property (@(posedge clk) disable iff (!past_valid_reg) cmd_pre);
  c_pall :
  cover property (@(posedge clk) disable iff (!past_valid_reg) cmd_pall);
  c_ref :
  cover property (@(posedge clk) disable iff (!past_valid_reg) cmd_ref);

endmodule

bind dra_cmd_in dra_cmd_in_checker #(
    .BA_W (BA_W),
    .ROW_W(ROW_W)
) u_dra_cmd_in_checker (.*);
