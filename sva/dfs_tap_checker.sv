// dfs_tap_checker: bound assertions on the tap. The tapped stream keeps its
// offer unchanged while it waits; a transfer is registered exactly when valid
// and ready were high; the address map and the flags follow the registered fields.
module dfs_tap_checker #(
    parameter BA_W   = 4,
    parameter ROW_W  = 16,
    parameter COL_W  = 10,
    parameter TS_W   = 16,
    parameter ADDR_W = 30
) (
    input logic              clk,
    input logic              rst_n,
    input logic              s_txn_valid,
    input logic              s_txn_ready,
    input logic              s_txn_outcome,
    input logic [       3:0] s_txn_reason,
    input logic              s_txn_dir,
    input logic [  BA_W-1:0] s_txn_bank,
    input logic [ ROW_W-1:0] s_txn_row,
    input logic [       1:0] s_txn_row_flag,
    input logic [ COL_W-1:0] s_txn_col,
    input logic [       2:0] s_txn_burst_len,
    input logic [       1:0] s_txn_burst_flag,
    input logic [  TS_W-1:0] s_txn_issue_ts,
    input logic [  TS_W-1:0] s_txn_end_ts,
    input logic              cfg_map,
    input logic              tap_valid,
    input logic              tap_outcome,
    input logic              tap_unframed,
    input logic              tap_dir,
    input logic [ADDR_W-1:0] tap_addr,
    input logic              tap_placed,
    input logic              tap_burst_known,
    input logic [       2:0] tap_burst_len,
    input logic [  TS_W-1:0] tap_issue_ts,
    input logic [  TS_W-1:0] tap_end_ts
);

  `include "dfs_defs.vh"

  localparam FIELDS_W = 1 + 4 + 1 + BA_W + ROW_W + 2 + COL_W + 3 + 2 + 2 * TS_W;

  wire [FIELDS_W-1:0] fields = {
    s_txn_outcome,
    s_txn_reason,
    s_txn_dir,
    s_txn_bank,
    s_txn_row,
    s_txn_row_flag,
    s_txn_col,
    s_txn_burst_len,
    s_txn_burst_flag,
    s_txn_issue_ts,
    s_txn_end_ts
  };

  // Values at the previous edge.
  logic past_rst_n;
  logic past_valid;
  logic past_ready;
  logic [FIELDS_W-1:0] past_fields;
  logic past_outcome;
  logic [3:0] past_reason;
  logic past_dir;
  logic [BA_W-1:0] past_bank;
  logic [ROW_W-1:0] past_row;
  logic [1:0] past_row_flag;
  logic [COL_W-1:0] past_col;
  logic [2:0] past_burst_len;
  logic [1:0] past_burst_flag;
  logic [TS_W-1:0] past_issue_ts;
  logic [TS_W-1:0] past_end_ts;

  always_ff @(posedge clk) begin
    past_rst_n      <= rst_n;
    past_valid      <= s_txn_valid;
    past_ready      <= s_txn_ready;
    past_fields     <= fields;
    past_outcome    <= s_txn_outcome;
    past_reason     <= s_txn_reason;
    past_dir        <= s_txn_dir;
    past_bank       <= s_txn_bank;
    past_row        <= s_txn_row;
    past_row_flag   <= s_txn_row_flag;
    past_col        <= s_txn_col;
    past_burst_len  <= s_txn_burst_len;
    past_burst_flag <= s_txn_burst_flag;
    past_issue_ts   <= s_txn_issue_ts;
    past_end_ts     <= s_txn_end_ts;
  end

  wire [ADDR_W-1:0] expect_addr = (cfg_map == MAP_BANK_ROW_COL) ? {past_bank, past_row, past_col}
      : {past_row, past_bank, past_col};
  wire expect_known = ((past_burst_flag == RES_KNOWN) || (past_burst_flag == RES_CONFIG))
      && (past_burst_len >= BL_MIN) && (past_burst_len <= BL_MAX);
  // Unframed is the abandoned outcome with the one reason that is no hole; the
  // reason of a complete transfer means nothing.
  wire expect_unframed = (past_outcome == OUTCOME_ABANDONED) && (past_reason == REASON_UNFRAMED);

  // The tapped stream's own handshake: an offer not taken stays unchanged
  // while valid stays high. The producer has a reset of its own that this
  // block does not see, and its reset withdraws an offer, so a withdrawal is
  // not judged. This assumes that a producer reset always shows as at least
  // one cycle with valid low (valid is a flop of the producer, cleared by its
  // reset), so an offer followed directly by another is never a reset.
  a_offer_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_rst_n && past_valid && !past_ready && s_txn_valid |-> fields == past_fields)
  else $error("dfs_tap: tapped offer changed before it was taken");

  a_transfer_registered :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_rst_n |-> tap_valid == (past_valid && past_ready))
  else $error("dfs_tap: tap_valid %b, valid %b ready %b", tap_valid, past_valid, past_ready);

  a_empty_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n) !past_rst_n |-> !tap_valid)
  else $error("dfs_tap: a transfer registered during reset");

  a_fields_registered :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_rst_n |-> (tap_outcome == past_outcome) && (tap_dir == past_dir)
          && (tap_burst_len == past_burst_len) && (tap_issue_ts == past_issue_ts)
          && (tap_end_ts == past_end_ts))
  else $error("dfs_tap: registered fields differ from the sampled ones");

  a_address_map :
  assert property (@(posedge clk) disable iff (!rst_n) past_rst_n |-> tap_addr == expect_addr)
  else $error("dfs_tap: address %h, map %b gives %h", tap_addr, cfg_map, expect_addr);

  a_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_rst_n |-> (tap_placed == (past_row_flag == RES_KNOWN))
          && (tap_burst_known == expect_known))
  else
    $error(
        "dfs_tap: placed %b burst_known %b disagree with the flags", tap_placed, tap_burst_known
    );

  a_unframed :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_rst_n |-> tap_unframed == expect_unframed)
  else
    $error(
        "dfs_tap: unframed %b, outcome %b reason %0d gives %b",
        tap_unframed,
        past_outcome,
        past_reason,
        expect_unframed
    );

  a_unframed_is_abandoned :
  assert property (@(posedge clk) disable iff (!rst_n)
      tap_unframed |-> tap_outcome == OUTCOME_ABANDONED)
  else $error("dfs_tap: a complete transfer flagged unframed");

  a_empty_not_unframed :
  assert property (@(posedge clk) disable iff (!rst_n) !past_rst_n |-> !tap_unframed)
  else $error("dfs_tap: unframed flag set by the fields cleared at reset");

  c_transfer :
  cover property (@(posedge clk) disable iff (!rst_n) tap_valid);
  c_offer_waits :
  cover property (@(posedge clk) disable iff (!rst_n) s_txn_valid && !s_txn_ready);
  c_offer_withdrawn :
  cover property (@(posedge clk) disable iff (!rst_n)
      past_rst_n && past_valid && !past_ready && !s_txn_valid);
  c_unframed :
  cover property (@(posedge clk) disable iff (!rst_n) tap_valid && tap_unframed);
  c_unframed_reason_complete :
  cover property (@(posedge clk) disable iff (!rst_n)
      past_rst_n && tap_valid && (past_reason == REASON_UNFRAMED)
          && (tap_outcome == OUTCOME_COMPLETE));
  c_other_reason_abandoned :
  cover property (@(posedge clk) disable iff (!rst_n)
      past_rst_n && tap_valid && (past_reason != REASON_UNFRAMED)
          && (tap_outcome == OUTCOME_ABANDONED));

  // Meaningful in a four-state simulator or on a netlist; Verilator is
  // two-state and cannot produce an unknown value here.
  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) past_rst_n |-> !$isunknown(
      {
        tap_valid,
        tap_outcome,
        tap_unframed,
        tap_dir,
        tap_addr,
        tap_placed,
        tap_burst_known,
        tap_burst_len
      }
  ))
  else $error("dfs_tap: unknown value on a control output after reset");

endmodule

bind dfs_tap dfs_tap_checker #(
    .BA_W  (BA_W),
    .ROW_W (ROW_W),
    .COL_W (COL_W),
    .TS_W  (TS_W),
    .ADDR_W(ADDR_W)
) u_dfs_tap_checker (.*);
