// dcm_bank_tracker_checker: invariants of the event route. UNKNOWN is left
// only by an establishing event, abandonment always carries a reason, REFRESH
// abandons only open banks, and the bank table is never X once reset.
module dcm_bank_tracker_checker #(
    parameter int BANKS = 16,
    parameter int BA_W  = 4,
    parameter int ROW_W = 16
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   dev_reset,
    input logic [            3:0] cmd_kind,
    input logic [       BA_W-1:0] cmd_bank,
    input logic [      ROW_W-1:0] cmd_row,
    input logic                   cmd_mr0,
    input logic                   cmd_mode_reserved,
    input logic                   any_live_after_strobes,
    input logic [    BANKS*2-1:0] bank_state_flat,
    input logic [BANKS*ROW_W-1:0] bank_row_flat,
    input logic [            1:0] cmd_bank_state,
    input logic [      ROW_W-1:0] cmd_bank_row,
    input logic [      BANKS-1:0] abandon_banks,
    input logic [            3:0] abandon_reason,
    input logic                   illegal_evt,
    input logic                   mr0_write_legal,
    input logic                   mode_write_illegal
);

  `include "dcm_defs.vh"

  localparam logic [BANKS*BS_W-1:0] ALL_UNKNOWN = {BANKS{BS_UNKNOWN}};
  localparam logic [BANKS*BS_W-1:0] ALL_CLOSED = {BANKS{BS_CLOSED}};

  // Per-bank views as masks, so that the per-bank properties are written over
  // module-level vectors: Verilator 5.052 mis-samples a net declared inside a
  // generate loop when it is used in $past or across |=>.
  logic [BANKS-1:0] open_mask;
  logic [BANKS-1:0] unknown_mask;
  logic [BANKS-1:0] bad_encoding_mask;
  logic [BANKS-1:0] establish_mask;
  logic [BANKS-1:0] row_write_mask;
  always_comb begin
    open_mask = '0;
    unknown_mask = '0;
    bad_encoding_mask = '0;
    establish_mask = '0;
    row_write_mask = '0;
    for (int bank_idx = 0; bank_idx < BANKS; bank_idx++) begin
      logic [BS_W-1:0] state;
      logic addressed;
      state = bank_state_flat[bank_idx*BS_W+:BS_W];
      addressed = (cmd_bank == BA_W'(bank_idx));
      open_mask[bank_idx] = (state == BS_OPEN);
      unknown_mask[bank_idx] = (state == BS_UNKNOWN);
      bad_encoding_mask[bank_idx] = !(state inside {BS_UNKNOWN, BS_CLOSED, BS_OPEN});
      establish_mask[bank_idx] = dev_reset || (cmd_kind == CMD_PRECHARGE_ALL) ||
          (addressed && (cmd_kind inside {CMD_ACTIVATE, CMD_PRECHARGE}));
      row_write_mask[bank_idx] = !dev_reset && addressed && (cmd_kind == CMD_ACTIVATE);
    end
  end

  // Every bank outside write_mask holds the same row in now_rows as in old_rows.
  function automatic logic rows_kept(input logic [BANKS*ROW_W-1:0] old_rows,
                                     input logic [BANKS*ROW_W-1:0] now_rows,
                                     input logic [BANKS-1:0] write_mask);
    for (int bank_idx = 0; bank_idx < BANKS; bank_idx++) begin
      if (!write_mask[bank_idx] &&
          old_rows[bank_idx*ROW_W+:ROW_W] != now_rows[bank_idx*ROW_W+:ROW_W]) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Previous-cycle samples for the next-edge checks. Each is compared only
  // at an edge after a reset edge, when it holds the previous cycle's value.
  logic [BANKS-1:0] stay_unknown_prev;
  logic [BANKS-1:0] row_write_prev;
  logic [BANKS*ROW_W-1:0] bank_row_prev;
  logic [BA_W-1:0] cmd_bank_prev;
  logic [ROW_W-1:0] cmd_row_prev;
  always_ff @(posedge clk) begin
    stay_unknown_prev <= unknown_mask & ~establish_mask;
    row_write_prev <= row_write_mask;
    bank_row_prev <= bank_row_flat;
    cmd_bank_prev <= cmd_bank;
    cmd_row_prev <= cmd_row;
  end

  wire cmd_live = rst_n && !dev_reset;
  wire cmd_column = (cmd_kind == CMD_READ) || (cmd_kind == CMD_WRITE);
  wire [BANKS-1:0] left_unknown = stay_unknown_prev & ~unknown_mask;
  wire rows_unchanged = rows_kept(bank_row_prev, bank_row_flat, row_write_prev);
  wire opened_with_row = (bank_state_flat[cmd_bank_prev*BS_W+:BS_W] == BS_OPEN) &&
      (bank_row_flat[cmd_bank_prev*ROW_W+:ROW_W] == cmd_row_prev);
  wire table_known = !$isunknown(bank_state_flat);
  wire cmd_known = !$isunknown({dev_reset, cmd_kind, cmd_bank});
  wire ctrl_inputs_known = cmd_known && !$isunknown(
      {cmd_mr0, cmd_mode_reserved, any_live_after_strobes}
  );
  wire ctrl_outputs_known = !$isunknown(
      {
        cmd_bank_state,
        abandon_banks,
        abandon_reason,
        illegal_evt,
        mr0_write_legal,
        mode_write_illegal
      }
  );

  a_reset_all_unknown :
  assert property (@(posedge clk) !rst_n |=> bank_state_flat == ALL_UNKNOWN)
  else $error("bank table not all UNKNOWN after monitor reset: %h", bank_state_flat);

  a_dev_reset_all_closed :
  assert property (@(posedge clk) rst_n && dev_reset |=> bank_state_flat == ALL_CLOSED)
  else $error("bank table not all CLOSED after a device reset: %h", bank_state_flat);

  a_precharge_all_closed :
  assert property (@(posedge clk) cmd_live && cmd_kind == CMD_PRECHARGE_ALL
                   |=> bank_state_flat == ALL_CLOSED)
  else $error("bank table not all CLOSED after PRECHARGE_ALL: %h", bank_state_flat);

  a_unknown_left_only_by_event :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> left_unknown == '0)
  else $error("banks %h left UNKNOWN without an establishing event", left_unknown);

  a_row_written_only_by_activate :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> rows_unchanged)
  else $error("a bank row changed without an ACTIVATE of that bank");

  a_state_encoding :
  assert property (@(posedge clk) disable iff (!rst_n) bad_encoding_mask == '0)
  else $error("banks %h hold the unused state encoding", bad_encoding_mask);

  a_activate_opens :
  assert property (@(posedge clk)
                   cmd_live && cmd_kind == CMD_ACTIVATE && cmd_bank_state != BS_OPEN
                   |=> opened_with_row)
  else $error("ACTIVATE of bank %0d did not open it with row %h", cmd_bank_prev, cmd_row_prev);

  a_lookup_state :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cmd_bank_state == bank_state_flat[cmd_bank*BS_W+:BS_W])
  else $error("cmd_bank_state is not the table entry of cmd_bank");

  a_lookup_row :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cmd_bank_row == bank_row_flat[cmd_bank*ROW_W+:ROW_W])
  else $error("cmd_bank_row is not the table entry of cmd_bank");

  a_abandon_has_reason :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (abandon_banks != '0) == (abandon_reason != REASON_NONE))
  else $error("abandon_banks %h with reason %0d", abandon_banks, abandon_reason);

  a_refresh_abandons_open_only :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cmd_kind == CMD_REFRESH |-> (abandon_banks & ~open_mask) == '0)
  else $error("REFRESH abandons banks %h that are not OPEN (open %h)", abandon_banks, open_mask);

  a_mode_write_verdict_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(mr0_write_legal && mode_write_illegal))
  else $error("a mode write judged both legal and illegal");

  // Nothing is judged on an UNKNOWN bank: a column command or an ACTIVATE
  // that addresses one is never illegal on that account.
  a_unknown_not_judged :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cmd_bank_state == BS_UNKNOWN && (cmd_column || cmd_kind == CMD_ACTIVATE)
                   |-> !illegal_evt)
  else $error("command kind %0d judged illegal on an UNKNOWN bank", cmd_kind);

  a_device_reset_no_verdict :
  assert property (@(posedge clk) disable iff (!rst_n)
                   dev_reset |-> !illegal_evt && abandon_banks == '0 &&
                   !mr0_write_legal && !mode_write_illegal)
  else $error("a verdict or abandonment during device reset");

  // X: the table is defined from the first reset edge and stays defined while
  // the command inputs are; the outputs are then defined too.
  a_no_x_after_reset :
  assert property (@(posedge clk) !rst_n |=> table_known)
  else $error("bank table holds X after monitor reset");

  a_no_x_kept :
  assert property (@(posedge clk) rst_n && table_known && cmd_known |=> table_known)
  else $error("bank table became X from known state and inputs");

  a_no_x_outputs :
  assert property (@(posedge clk) table_known && ctrl_inputs_known |-> ctrl_outputs_known)
  else $error("control outputs hold X with a known table and known inputs");

endmodule

bind dcm_bank_tracker dcm_bank_tracker_checker #(
    .BANKS(BANKS),
    .BA_W (BA_W),
    .ROW_W(ROW_W)
) u_dcm_bank_tracker_checker (.*);
