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

  // Bank table. State is control and is reset to UNKNOWN (nothing witnessed).
  // A row is data: it is written by every ACTIVATE of its bank and read only
  // while that bank is OPEN, which only an ACTIVATE establishes, so it needs
  // no reset.
  reg  [ BANKS*BS_W-1:0] bank_state_reg;
  reg  [ BANKS*BS_W-1:0] bank_state_next;
  reg  [BANKS*ROW_W-1:0] bank_row_reg;
  reg  [BANKS*ROW_W-1:0] bank_row_next;

  // Array views of the registered table for the cmd_bank lookup (mux tree).
  wire [       BS_W-1:0] bank_state_arr  [0:BANKS-1];
  wire [      ROW_W-1:0] bank_row_arr    [0:BANKS-1];

  // Per-bank decodes, all in parallel.
  wire [      BANKS-1:0] bank_hit;
  wire [      BANKS-1:0] bank_open;

  genvar bank_gen;
  generate
    for (bank_gen = 0; bank_gen < BANKS; bank_gen = bank_gen + 1) begin : g_bank
      localparam [BA_W-1:0] BANK_ID = bank_gen;
      assign bank_state_arr[bank_gen] = bank_state_reg[bank_gen*BS_W+:BS_W];
      assign bank_row_arr[bank_gen]   = bank_row_reg[bank_gen*ROW_W+:ROW_W];
      assign bank_hit[bank_gen]       = (cmd_bank == BANK_ID);
      assign bank_open[bank_gen]      = (bank_state_reg[bank_gen*BS_W+:BS_W] == BS_OPEN);
    end
  endgenerate

  // A device reset comes first in the cycle and suppresses the command (the
  // decoder already shows DESELECT then; the gate keeps the order local).
  wire cmd_activate = !dev_reset && (cmd_kind == CMD_ACTIVATE);
  wire cmd_column = !dev_reset && ((cmd_kind == CMD_READ) || (cmd_kind == CMD_WRITE));
  wire cmd_precharge = !dev_reset && (cmd_kind == CMD_PRECHARGE);
  wire cmd_precharge_all = !dev_reset && (cmd_kind == CMD_PRECHARGE_ALL);
  wire cmd_refresh = !dev_reset && (cmd_kind == CMD_REFRESH);
  wire cmd_mode_write = !dev_reset && (cmd_kind == CMD_MODE_WRITE);
  wire cmd_reserved = !dev_reset && (cmd_kind == CMD_RESERVED);

  wire any_bank_open = |bank_open;
  wire target_open = |(bank_hit & bank_open);
  wire target_closed = (cmd_bank_state == BS_CLOSED);

  // Illegal rows of the legality table. UNKNOWN banks never make a command
  // illegal: a verdict that depends on them alone is withheld.
  wire activate_illegal = cmd_activate && target_open;
  wire column_illegal = cmd_column && target_closed;
  wire refresh_illegal = cmd_refresh && any_bank_open;
  wire mode_field_reserved = cmd_mr0 && cmd_mode_reserved;
  wire mode_illegal = any_bank_open || any_live_after_strobes || mode_field_reserved;

  assign cmd_bank_state = bank_state_arr[cmd_bank];
  assign cmd_bank_row = bank_row_arr[cmd_bank];
  assign illegal_evt = activate_illegal || column_illegal || refresh_illegal ||
      mode_write_illegal || cmd_reserved;
  assign mode_write_illegal = cmd_mode_write && mode_illegal;
  assign mr0_write_legal = cmd_mode_write && cmd_mr0 && !mode_illegal;

  // Next state, bank by bank. Where the device's reaction is undefined
  // (ACTIVATE of an open bank, REFRESH with banks open, a reserved command)
  // the state it touches becomes UNKNOWN rather than a guess.
  integer bank_idx;
  always @* begin
    bank_state_next = bank_state_reg;
    bank_row_next   = bank_row_reg;
    for (bank_idx = 0; bank_idx < BANKS; bank_idx = bank_idx + 1) begin
      if (dev_reset || cmd_precharge_all) begin
        bank_state_next[bank_idx*BS_W+:BS_W] = BS_CLOSED;
      end else if (cmd_reserved) begin
        bank_state_next[bank_idx*BS_W+:BS_W] = BS_UNKNOWN;
      end else if (cmd_refresh && bank_open[bank_idx]) begin
        bank_state_next[bank_idx*BS_W+:BS_W] = BS_UNKNOWN;
      end else if (cmd_activate && bank_hit[bank_idx]) begin
        if (bank_open[bank_idx]) begin
          bank_state_next[bank_idx*BS_W+:BS_W] = BS_UNKNOWN;
        end else begin
          bank_state_next[bank_idx*BS_W+:BS_W] = BS_OPEN;
        end
      end else if (cmd_precharge && bank_hit[bank_idx]) begin
        bank_state_next[bank_idx*BS_W+:BS_W] = BS_CLOSED;
      end
      if (cmd_activate && bank_hit[bank_idx]) begin
        bank_row_next[bank_idx*ROW_W+:ROW_W] = cmd_row;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      bank_state_reg <= {BANKS{BS_UNKNOWN}};
    end else begin
      bank_state_reg <= bank_state_next;
    end
  end

  always @(posedge clk) begin
    bank_row_reg <= bank_row_next;
  end

  // Banks whose LIVE transactions this command abandons, with the reason.
  reg [   BANKS-1:0] abandon_mask;
  reg [REASON_W-1:0] abandon_code;
  always @* begin
    abandon_mask = {BANKS{1'b0}};
    abandon_code = REASON_NONE;
    if (activate_illegal) begin
      abandon_mask = bank_hit;
      abandon_code = REASON_ILLEGAL_CMD;
    end else if (cmd_precharge) begin
      abandon_mask = bank_hit;
      abandon_code = REASON_PRECHARGE;
    end else if (cmd_precharge_all) begin
      abandon_mask = {BANKS{1'b1}};
      abandon_code = REASON_PRECHARGE_ALL;
    end else if (refresh_illegal) begin
      abandon_mask = bank_open;
      abandon_code = REASON_ILLEGAL_CMD;
    end else if (mode_write_illegal || cmd_reserved) begin
      abandon_mask = {BANKS{1'b1}};
      abandon_code = REASON_ILLEGAL_CMD;
    end
  end

  assign bank_state_flat = bank_state_reg;
  assign bank_row_flat   = bank_row_reg;
  assign abandon_banks   = abandon_mask;
  assign abandon_reason  = abandon_code;

endmodule
