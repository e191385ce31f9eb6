// dcm_report_props: one-expression properties of the report unit for
// SymbiYosys, with the pending queue's reason invariant and the framer's
// one-hot verdicts on LIVE slots assumed; the age matrix is left free. Each
// names the checker property it mirrors.
module dcm_report_props #(
    parameter int PEND_DEPTH = 8,
    parameter int BA_W       = 4,
    parameter int ROW_W      = 16,
    parameter int COL_W      = 10,
    parameter int TS_W       = 16
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic [                 TS_W-1:0] ts_now,
    input logic [         PEND_DEPTH*2-1:0] slot_life_flat,
    input logic [         PEND_DEPTH*4-1:0] slot_reason_flat,
    input logic [PEND_DEPTH*PEND_DEPTH-1:0] slot_older_flat,
    input logic [           PEND_DEPTH-1:0] slot_complete,
    input logic [           PEND_DEPTH-1:0] slot_incomplete,
    input logic                             m_txn_valid,
    input logic                             m_txn_ready,
    input logic                             m_txn_outcome,
    input logic [                      3:0] m_txn_reason,
    input logic                             m_txn_dir,
    input logic [                 BA_W-1:0] m_txn_bank,
    input logic [                ROW_W-1:0] m_txn_row,
    input logic [                      1:0] m_txn_row_flag,
    input logic [                COL_W-1:0] m_txn_col,
    input logic [                      2:0] m_txn_burst_len,
    input logic [                      1:0] m_txn_burst_flag,
    input logic [                 TS_W-1:0] m_txn_issue_ts,
    input logic [                 TS_W-1:0] m_txn_end_ts,
    input logic [           PEND_DEPTH-1:0] slot_release,
    input logic                             rpt_load,
    input logic                             rpt_abandoned
);

  `include "dcm_defs.vh"

  localparam int PAYLOAD_W = 1 + REASON_W + 1 + BA_W + ROW_W + RES_W + COL_W + BL_W + RES_W +
      TS_W + TS_W;

  // Formal-only flops: the first cycle is a monitor reset, and the previous
  // cycle's values stand in for $past in one-expression properties.
  /* verilator lint_off PROCASSINIT */
  logic init_reg = 1'b1;
  logic past_chk_reg = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic past_stall_reg;
  logic [PAYLOAD_W-1:0] past_payload_reg;
  logic past_now_load_reg;
  logic past_now_complete_reg;
  logic [TS_W-1:0] past_ts_reg;

  logic [PEND_DEPTH-1:0] live_mask;
  logic [PEND_DEPTH-1:0] finished_mask;
  logic [PEND_DEPTH-1:0] abandoned_mask;
  logic [PEND_DEPTH-1:0] kept_mask;
  integer slot_idx;
  always_comb begin
    for (slot_idx = 0; slot_idx < PEND_DEPTH; slot_idx++) begin
      live_mask[slot_idx] = slot_life_flat[slot_idx*LIFE_W+:LIFE_W] == LIFE_LIVE;
      finished_mask[slot_idx] = slot_life_flat[slot_idx*LIFE_W+:LIFE_W] >= LIFE_DONE;
      abandoned_mask[slot_idx] = slot_life_flat[slot_idx*LIFE_W+:LIFE_W] == LIFE_ABANDONED;
      // Kept: finished in step 2 while the register could not load.
      kept_mask[slot_idx] = (slot_life_flat[slot_idx*LIFE_W+:LIFE_W] == LIFE_DONE) ||
          (abandoned_mask[slot_idx] &&
          (slot_reason_flat[slot_idx*REASON_W+:REASON_W] == REASON_DATA_INCOMPLETE));
    end
  end

  // The slot finishing in step 2 (its last beat, else its missed beat) is
  // taken when no slot is kept, reported as it finishes and stamped now.
  // Otherwise the pool is the kept slots if any, else every finished slot.
  wire [PEND_DEPTH-1:0] verdict = slot_complete | slot_incomplete;
  wire any_kept = kept_mask != '0;
  wire bypass = (verdict != '0) && !any_kept;
  wire bypass_complete = slot_complete != '0;
  wire bypass_missed = !bypass_complete && (slot_incomplete != '0);
  wire [PEND_DEPTH-1:0] bypass_slot = bypass_complete ? slot_complete : slot_incomplete;
  wire [PEND_DEPTH-1:0] pool_mask = any_kept ? kept_mask : finished_mask;
  wire can_load = !m_txn_valid || m_txn_ready;
  wire expect_abandoned = bypass ? bypass_missed : ((slot_release & abandoned_mask) != '0);

  wire [PAYLOAD_W-1:0] payload = {
    m_txn_outcome,
    m_txn_reason,
    m_txn_dir,
    m_txn_bank,
    m_txn_row,
    m_txn_row_flag,
    m_txn_col,
    m_txn_burst_len,
    m_txn_burst_flag,
    m_txn_issue_ts,
    m_txn_end_ts
  };

  always_ff @(posedge clk) begin
    init_reg              <= 1'b0;
    past_chk_reg          <= !init_reg && rst_n;
    past_stall_reg        <= m_txn_valid && !m_txn_ready;
    past_payload_reg      <= payload;
    past_now_load_reg     <= rpt_load && bypass;
    past_now_complete_reg <= bypass_complete;
    past_ts_reg           <= ts_now;
  end

  // What the pending queue guarantees (its a_reason_matches_life, proved in
  // dcm_pend_queue_props): an ABANDONED slot always holds a reason.
  genvar slot;
  generate
    for (slot = 0; slot < PEND_DEPTH; slot++) begin : g_slot
      always_comb begin
        assume ((slot_life_flat[slot*LIFE_W+:LIFE_W] != LIFE_ABANDONED) ||
                (slot_reason_flat[slot*REASON_W+:REASON_W] != REASON_NONE));
      end
    end
  endgenerate

  // What the framer guarantees (dcm_pend_queue_props assumes the same):
  // strobe verdicts are one-hot or zero (x & (x - 1) == 0, as read_slang
  // takes no $onehot0) and fall only on a LIVE slot.
  always_comb begin
    if (init_reg) assume (!rst_n);
    assume ((verdict & (verdict - 1'b1)) == '0);
    assume ((verdict & ~live_mask) == '0);
  end

  // Mirrors a_hold_while_stalled.
  a_hold_while_stalled :
  assert property (@(posedge clk) !past_chk_reg || !past_stall_reg ||
      (m_txn_valid && (payload == past_payload_reg)));

  // Mirrors a_abandoned_has_reason.
  a_abandoned_has_reason :
  assert property (@(posedge clk) init_reg || !rst_n || !m_txn_valid ||
      (m_txn_outcome != OUTCOME_ABANDONED) || (m_txn_reason != REASON_NONE));

  // Mirrors a_never_from_live: a LIVE slot is taken only as the bypass.
  a_never_from_live :
  assert property (@(posedge clk) init_reg || !rst_n ||
      (((slot_release & live_mask & ~(bypass ? verdict : '0)) == '0) &&
      ((slot_release & ~live_mask & ~finished_mask) == '0)));

  // Mirrors a_load_when_work: the register is never left empty while a
  // finished or finishing transaction could load.
  a_load_when_work :
  assert property (@(posedge clk) init_reg || !rst_n ||
      (rpt_load == (can_load && (bypass || (finished_mask != '0)))));

  // Mirrors a_bypass_first.
  a_bypass_first :
  assert property (@(posedge clk) init_reg || !rst_n || !can_load || !bypass ||
      (slot_release == bypass_slot));

  // Mirrors a_oldest_first in part: without a bypass, a slot taken is of the
  // pool (kept first) and no other slot of the pool is older. That one is
  // taken at all needs an age order, which the free matrix here lacks.
  genvar pool_slot;
  generate
    for (pool_slot = 0; pool_slot < PEND_DEPTH; pool_slot++) begin : g_oldest
      a_oldest_first :
      assert property (@(posedge clk) init_reg || !rst_n || !can_load || bypass ||
          !slot_release[pool_slot] || (pool_mask[pool_slot] &&
          ((slot_older_flat[pool_slot*PEND_DEPTH+:PEND_DEPTH] & pool_mask &
          ~(PEND_DEPTH'(1) << pool_slot)) == '0)));
    end
  endgenerate

  // Mirrors a_abandoned_flag.
  a_abandoned_flag :
  assert property (@(posedge clk) init_reg || !rst_n ||
      (rpt_abandoned == (rpt_load && expect_abandoned)));

  // Mirrors a_load_payload for the slot finishing now with nothing kept:
  // complete with reason NONE, or abandoned DATA_INCOMPLETE by a missed beat;
  // end stamp = ts_now.
  a_bypass_payload :
  assert property (@(posedge clk) !past_chk_reg || !past_now_load_reg || (m_txn_valid &&
      (m_txn_outcome == (past_now_complete_reg ? OUTCOME_COMPLETE : OUTCOME_ABANDONED)) &&
      (m_txn_reason == (past_now_complete_reg ? REASON_NONE : REASON_DATA_INCOMPLETE)) &&
      (m_txn_end_ts == past_ts_reg)));

  // Mirrors a_complete_no_reason.
  a_complete_no_reason :
  assert property (@(posedge clk) init_reg || !rst_n || !m_txn_valid ||
      (m_txn_outcome != OUTCOME_COMPLETE) || (m_txn_reason == REASON_NONE));

endmodule

bind dcm_report dcm_report_props #(
    .PEND_DEPTH(PEND_DEPTH),
    .BA_W(BA_W),
    .ROW_W(ROW_W),
    .COL_W(COL_W),
    .TS_W(TS_W)
) u_dcm_report_props (.*);
