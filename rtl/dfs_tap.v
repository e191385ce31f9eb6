// dfs_tap: T registers of the tapped transaction stream (a transfer is valid and
// ready together) and, on them, the address map, the placed flag, the burst
// resolution and the unframed flag that the region match needs in S1.
module dfs_tap #(
    parameter BA_W   = 4,
    parameter ROW_W  = 16,
    parameter COL_W  = 10,
    parameter TS_W   = 16,
    parameter ADDR_W = 30
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              s_txn_valid,
    input  wire              s_txn_ready,
    input  wire              s_txn_outcome,
    input  wire [       3:0] s_txn_reason,
    input  wire              s_txn_dir,
    input  wire [  BA_W-1:0] s_txn_bank,
    input  wire [ ROW_W-1:0] s_txn_row,
    input  wire [       1:0] s_txn_row_flag,
    input  wire [ COL_W-1:0] s_txn_col,
    input  wire [       2:0] s_txn_burst_len,
    input  wire [       1:0] s_txn_burst_flag,
    input  wire [  TS_W-1:0] s_txn_issue_ts,
    input  wire [  TS_W-1:0] s_txn_end_ts,
    input  wire              cfg_map,
    output wire              tap_valid,
    output wire              tap_outcome,
    output wire              tap_unframed,
    output wire              tap_dir,
    output wire [ADDR_W-1:0] tap_addr,
    output wire              tap_placed,
    output wire              tap_burst_known,
    output wire [       2:0] tap_burst_len,
    output wire [  TS_W-1:0] tap_issue_ts,
    output wire [  TS_W-1:0] tap_end_ts
);

  `include "dfs_defs.vh"

  reg                valid_reg;
  reg                outcome_reg;
  reg [REASON_W-1:0] reason_reg;
  reg                dir_reg;
  reg [    BA_W-1:0] bank_reg;
  reg [   ROW_W-1:0] row_reg;
  reg [   RES_W-1:0] row_flag_reg;
  reg [   COL_W-1:0] col_reg;
  reg [    BL_W-1:0] burst_len_reg;
  reg [   RES_W-1:0] burst_flag_reg;
  reg [    TS_W-1:0] issue_ts_reg;
  reg [    TS_W-1:0] end_ts_reg;

  // The fields load every cycle; only valid_reg says whether they are a
  // transfer. They are reset too, so the S1 logic never sees unknown values.
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg      <= 1'b0;
      outcome_reg    <= 1'b0;
      reason_reg     <= {REASON_W{1'b0}};
      dir_reg        <= 1'b0;
      bank_reg       <= {BA_W{1'b0}};
      row_reg        <= {ROW_W{1'b0}};
      row_flag_reg   <= RES_UNKNOWN;
      col_reg        <= {COL_W{1'b0}};
      burst_len_reg  <= {BL_W{1'b0}};
      burst_flag_reg <= RES_UNKNOWN;
      issue_ts_reg   <= {TS_W{1'b0}};
      end_ts_reg     <= {TS_W{1'b0}};
    end else begin
      valid_reg      <= s_txn_valid && s_txn_ready;
      outcome_reg    <= s_txn_outcome;
      reason_reg     <= s_txn_reason;
      dir_reg        <= s_txn_dir;
      bank_reg       <= s_txn_bank;
      row_reg        <= s_txn_row;
      row_flag_reg   <= s_txn_row_flag;
      col_reg        <= s_txn_col;
      burst_len_reg  <= s_txn_burst_len;
      burst_flag_reg <= s_txn_burst_flag;
      issue_ts_reg   <= s_txn_issue_ts;
      end_ts_reg     <= s_txn_end_ts;
    end
  end

  // Row-bank-column keeps a row's banks adjacent (bank interleave); bank-row-
  // column keeps each bank's rows adjacent. Both are plain concatenations.
  assign tap_addr = (cfg_map == MAP_BANK_ROW_COL) ? {bank_reg, row_reg, col_reg}
      : {row_reg, bank_reg, col_reg};

  // Only a witnessed row gives an address; a configured length is as good as
  // an observed one for the step, a code outside 1..4 is no length at all.
  assign tap_placed = (row_flag_reg == RES_KNOWN);
  assign tap_burst_known = ((burst_flag_reg == RES_KNOWN) || (burst_flag_reg == RES_CONFIG))
      && (burst_len_reg >= BL_MIN) && (burst_len_reg <= BL_MAX);

  assign tap_valid = valid_reg;
  assign tap_outcome = outcome_reg;
  // An abandon the monitor did not frame says nothing of whether the data came.
  assign tap_unframed = (outcome_reg == OUTCOME_ABANDONED) && (reason_reg == REASON_UNFRAMED);
  assign tap_dir = dir_reg;
  assign tap_burst_len = burst_len_reg;
  assign tap_issue_ts = issue_ts_reg;
  assign tap_end_ts = end_ts_reg;

endmodule
