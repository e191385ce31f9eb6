// dcm_bank_tracker_props: one-expression properties of the bank tracker for
// SymbiYosys: a bank leaves UNKNOWN only on an event that establishes its
// state, and an abandonment carries a reason. Each names the checker property
// it mirrors.
module dcm_bank_tracker_props #(
    parameter int BANKS = 16,
    parameter int BA_W  = 4
) (
    input logic               clk,
    input logic               rst_n,
    input logic               dev_reset,
    input logic [        3:0] cmd_kind,
    input logic [   BA_W-1:0] cmd_bank,
    input logic [BANKS*2-1:0] bank_state_flat,
    input logic [  BANKS-1:0] abandon_banks,
    input logic [        3:0] abandon_reason
);

  `include "dcm_defs.vh"

  // Formal-only flops: the first cycle is a monitor reset, and the previous
  // cycle's values stand in for $past in one-expression properties.
  /* verilator lint_off PROCASSINIT */
  logic                  init_reg = 1'b1;
  logic                  past_valid_reg = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic                  past_all_event_reg;
  logic                  past_bank_event_reg;
  logic [      BA_W-1:0] past_bank_reg;
  logic [BANKS*BS_W-1:0] past_state_reg;

  always_ff @(posedge clk) begin
    init_reg            <= 1'b0;
    past_valid_reg      <= !init_reg;
    // Events that set every bank: a device reset or PRECHARGE_ALL.
    past_all_event_reg  <= dev_reset || (cmd_kind == CMD_PRECHARGE_ALL);
    // Events that set the addressed bank: ACTIVATE or PRECHARGE.
    past_bank_event_reg <= (cmd_kind == CMD_ACTIVATE) || (cmd_kind == CMD_PRECHARGE);
    past_bank_reg       <= cmd_bank;
    past_state_reg      <= bank_state_flat;
  end

  always_comb begin
    if (init_reg) assume (!rst_n);
  end

  // Mirrors a_abandon_has_reason: the queue relies on it.
  a_abandon_has_reason :
  assert property (@(posedge clk) (abandon_banks == '0) || (abandon_reason != REASON_NONE));

  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank++) begin : g_bank
      localparam [BA_W-1:0] BANK_ID = bank;

      // Mirrors a_unknown_left_only_by_event.
      a_unknown_left_only_by_event :
      assert property (@(posedge clk) !past_valid_reg ||
          (past_state_reg[bank*BS_W+:BS_W] != BS_UNKNOWN) ||
          (bank_state_flat[bank*BS_W+:BS_W] == BS_UNKNOWN) || past_all_event_reg ||
          (past_bank_event_reg && (past_bank_reg == BANK_ID)));
    end
  endgenerate

endmodule

bind dcm_bank_tracker dcm_bank_tracker_props #(
    .BANKS(BANKS),
    .BA_W (BA_W)
) u_dcm_bank_tracker_props (.*);
