// dcm_report_checker: bound assertions on the report register. Valid/ready
// stability, selection (the oldest slot kept by a stall, else the one finishing
// in this cycle's step 2, else the oldest finished one), one-hot release,
// outcome and reason coherent, payload from the chosen slot, no X once reset.
module dcm_report_checker #(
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
    input logic [           PEND_DEPTH-1:0] slot_dir,
    input logic [      PEND_DEPTH*BA_W-1:0] slot_bank_flat,
    input logic [     PEND_DEPTH*ROW_W-1:0] slot_row_flat,
    input logic [         PEND_DEPTH*2-1:0] slot_row_res_flat,
    input logic [     PEND_DEPTH*COL_W-1:0] slot_col_flat,
    input logic [         PEND_DEPTH*3-1:0] slot_bl_flat,
    input logic [         PEND_DEPTH*2-1:0] slot_burst_res_flat,
    input logic [      PEND_DEPTH*TS_W-1:0] slot_issue_ts_flat,
    input logic [      PEND_DEPTH*TS_W-1:0] slot_end_ts_flat,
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

  // Checker-only flop: the output register is defined from the first reset.
  /* verilator lint_off PROCASSINIT */
  logic seen_reset = 1'b0;
  /* verilator lint_on PROCASSINIT */
  always_ff @(posedge clk) begin
    if (!rst_n) seen_reset <= 1'b1;
  end

  wire                   checking = rst_n && seen_reset;
  wire                   can_load = !m_txn_valid || m_txn_ready;

  // Slot decodes, the oldest kept and the oldest finished slot, and the fields
  // of the slot named by slot_release, rebuilt here from the flat ports. A kept
  // slot finished in step 2 while the register could not load: DONE, or
  // ABANDONED with reason DATA_INCOMPLETE.
  logic [PEND_DEPTH-1:0] live_mask;
  logic [PEND_DEPTH-1:0] finished_mask;
  logic [PEND_DEPTH-1:0] kept_mask;
  logic [PEND_DEPTH-1:0] oldest_finished;
  logic [PEND_DEPTH-1:0] oldest_kept;
  logic                  rel_abandoned;
  logic [  REASON_W-1:0] rel_reason;
  logic                  rel_dir;
  logic [      BA_W-1:0] rel_bank;
  logic [     ROW_W-1:0] rel_row;
  logic [     RES_W-1:0] rel_row_res;
  logic [     COL_W-1:0] rel_col;
  logic [      BL_W-1:0] rel_bl;
  logic [     RES_W-1:0] rel_burst_res;
  logic [      TS_W-1:0] rel_issue_ts;
  logic [      TS_W-1:0] rel_end_ts;
  always_comb begin
    live_mask = '0;
    finished_mask = '0;
    kept_mask = '0;
    oldest_finished = '0;
    oldest_kept = '0;
    rel_abandoned = 1'b0;
    rel_reason = '0;
    rel_dir = 1'b0;
    rel_bank = '0;
    rel_row = '0;
    rel_row_res = '0;
    rel_col = '0;
    rel_bl = '0;
    rel_burst_res = '0;
    rel_issue_ts = '0;
    rel_end_ts = '0;
    for (int slot_idx = 0; slot_idx < PEND_DEPTH; slot_idx++) begin
      logic [LIFE_W-1:0] life;
      life = slot_life_flat[slot_idx*LIFE_W+:LIFE_W];
      live_mask[slot_idx] = (life == LIFE_LIVE);
      finished_mask[slot_idx] = (life == LIFE_DONE) || (life == LIFE_ABANDONED);
      kept_mask[slot_idx] = (life == LIFE_DONE) || ((life == LIFE_ABANDONED) &&
          (slot_reason_flat[slot_idx*REASON_W+:REASON_W] == REASON_DATA_INCOMPLETE));
    end
    for (int slot_idx = 0; slot_idx < PEND_DEPTH; slot_idx++) begin
      logic older_finished;
      logic older_kept;
      older_finished = 1'b0;
      older_kept = 1'b0;
      for (int other_idx = 0; other_idx < PEND_DEPTH; other_idx++) begin
        if (other_idx != slot_idx && slot_older_flat[slot_idx*PEND_DEPTH+other_idx]) begin
          if (finished_mask[other_idx]) older_finished = 1'b1;
          if (kept_mask[other_idx]) older_kept = 1'b1;
        end
      end
      oldest_finished[slot_idx] = finished_mask[slot_idx] && !older_finished;
      oldest_kept[slot_idx] = kept_mask[slot_idx] && !older_kept;
      if (slot_release[slot_idx]) begin
        rel_abandoned = (slot_life_flat[slot_idx*LIFE_W+:LIFE_W] == LIFE_ABANDONED);
        rel_reason = slot_reason_flat[slot_idx*REASON_W+:REASON_W];
        rel_dir = slot_dir[slot_idx];
        rel_bank = slot_bank_flat[slot_idx*BA_W+:BA_W];
        rel_row = slot_row_flat[slot_idx*ROW_W+:ROW_W];
        rel_row_res = slot_row_res_flat[slot_idx*RES_W+:RES_W];
        rel_col = slot_col_flat[slot_idx*COL_W+:COL_W];
        rel_bl = slot_bl_flat[slot_idx*BL_W+:BL_W];
        rel_burst_res = slot_burst_res_flat[slot_idx*RES_W+:RES_W];
        rel_issue_ts = slot_issue_ts_flat[slot_idx*TS_W+:TS_W];
        rel_end_ts = slot_end_ts_flat[slot_idx*TS_W+:TS_W];
      end
    end
  end

  // The slot finishing in this cycle's step 2 (its last beat, else its missed
  // beat) bypasses its life register only when no slot is kept: reported as it
  // finishes, stamped now. With a kept slot it stays in the queue, so the
  // step-2 finishes go out in the order they finished.
  wire [PEND_DEPTH-1:0] finishing_now = slot_complete | slot_incomplete;
  wire any_kept = kept_mask != '0;
  wire bypass = (finishing_now != '0) && !any_kept;
  wire bypass_complete = bypass && (slot_complete != '0);
  wire bypass_missed = bypass && !bypass_complete;
  wire [PEND_DEPTH-1:0] bypass_slot = (slot_complete != '0) ? slot_complete : slot_incomplete;
  wire [PEND_DEPTH-1:0] oldest_pool = any_kept ? oldest_kept : oldest_finished;
  wire [TS_W-1:0] expect_end_ts = bypass ? ts_now : rel_end_ts;
  wire expect_abandoned = bypass ? bypass_missed : rel_abandoned;
  wire [REASON_W-1:0] expect_reason = bypass_missed ? REASON_DATA_INCOMPLETE :
      (!bypass && rel_abandoned) ? rel_reason : REASON_NONE;

  a_hold_while_stalled :
  assert property (@(posedge clk) disable iff (!checking)
      m_txn_valid && !m_txn_ready |=> m_txn_valid && $stable(
      m_txn_outcome
  ) && $stable(
      m_txn_reason
  ) && $stable(
      m_txn_dir
  ) && $stable(
      m_txn_bank
  ) && $stable(
      m_txn_row
  ) && $stable(
      m_txn_row_flag
  ) && $stable(
      m_txn_col
  ) && $stable(
      m_txn_burst_len
  ) && $stable(
      m_txn_burst_flag
  ) && $stable(
      m_txn_issue_ts
  ) && $stable(
      m_txn_end_ts
  ))
  else $error("m_txn_* changed while valid and not ready");

  a_release_onehot :
  assert property (@(posedge clk) disable iff (!checking) $onehot0(slot_release))
  else $error("slot_release not one-hot: %b", slot_release);

  a_release_is_load :
  assert property (@(posedge clk) disable iff (!checking)
      (slot_release != '0) == rpt_load && (!rpt_load || can_load))
  else $error("slot_release %b, rpt_load %0b, can_load %0b", slot_release, rpt_load, can_load);

  // A LIVE transaction is never published, unless it finishes now (its last
  // beat or its missed beat) with no slot kept.
  a_never_from_live :
  assert property (@(posedge clk) disable iff (!checking)
      (slot_release & live_mask & ~(bypass ? finishing_now : '0)) == '0 &&
      (slot_release & ~live_mask & ~finished_mask) == '0)
  else
    $error(
        "report taken from slot %b, live %b, finished %b, kept %b, completing %b, missing its beat %b",
        slot_release,
        live_mask,
        finished_mask,
        kept_mask,
        slot_complete,
        slot_incomplete
    );

  a_load_when_work :
  assert property (@(posedge clk) disable iff (!checking)
      rpt_load == (can_load && (bypass || finished_mask != '0)))
  else
    $error(
        "rpt_load %0b with can_load %0b, completing %b, missing its beat %b, finished %b",
        rpt_load,
        can_load,
        slot_complete,
        slot_incomplete,
        finished_mask
    );

  a_bypass_first :
  assert property (@(posedge clk) disable iff (!checking)
      can_load && bypass |-> slot_release == bypass_slot)
  else
    $error(
        "slot finishing now not taken with nothing kept: completing %b, missing its beat %b, took %b",
        slot_complete,
        slot_incomplete,
        slot_release
    );

  // Without a bypass: the oldest kept slot if any is kept (even while a slot
  // finishes now), else the oldest finished slot, else none.
  a_oldest_first :
  assert property (@(posedge clk) disable iff (!checking)
      can_load && !bypass |-> slot_release == oldest_pool)
  else
    $error(
        "took %b, oldest kept slot is %b, oldest finished slot is %b, finishing now %b",
        slot_release,
        oldest_kept,
        oldest_finished,
        finishing_now
    );

  a_abandoned_flag :
  assert property (@(posedge clk) disable iff (!checking)
      rpt_abandoned == (rpt_load && expect_abandoned))
  else $error("rpt_abandoned %0b, expected %0b", rpt_abandoned, rpt_load && expect_abandoned);

  a_load_payload :
  assert property (@(posedge clk) disable iff (!checking)
      rpt_load |=> m_txn_valid && m_txn_outcome == $past(
      expect_abandoned
  ) && m_txn_reason == $past(
      expect_reason
  ) && m_txn_end_ts == $past(
      expect_end_ts
  ) && m_txn_dir == $past(
      rel_dir
  ) && m_txn_bank == $past(
      rel_bank
  ) && m_txn_row == $past(
      rel_row
  ) && m_txn_row_flag == $past(
      rel_row_res
  ) && m_txn_col == $past(
      rel_col
  ) && m_txn_burst_len == $past(
      rel_bl
  ) && m_txn_burst_flag == $past(
      rel_burst_res
  ) && m_txn_issue_ts == $past(
      rel_issue_ts
  ))
  else $error("report payload does not match the slot it was taken from");

  a_empty_when_idle :
  assert property (@(posedge clk) disable iff (!checking) can_load && !rpt_load |=> !m_txn_valid)
  else $error("m_txn_valid high with nothing loaded");

  a_abandoned_has_reason :
  assert property (@(posedge clk) disable iff (!checking)
      m_txn_valid && m_txn_outcome == OUTCOME_ABANDONED |-> m_txn_reason != REASON_NONE)
  else $error("abandoned report without a reason");

  a_complete_no_reason :
  assert property (@(posedge clk) disable iff (!checking)
      m_txn_valid && m_txn_outcome == OUTCOME_COMPLETE |-> m_txn_reason == REASON_NONE)
  else $error("complete report with reason %0d", m_txn_reason);

  a_unknown_fields_zero :
  assert property (@(posedge clk) disable iff (!checking)
      m_txn_valid |-> m_txn_row_flag != RES_CONFIG &&
      (m_txn_row_flag != RES_UNKNOWN || m_txn_row == '0) &&
      (m_txn_burst_flag != RES_UNKNOWN || m_txn_burst_len == BL_NONE))
  else
    $error(
        "report row flag %0d row %h, burst flag %0d code %0d",
        m_txn_row_flag,
        m_txn_row,
        m_txn_burst_flag,
        m_txn_burst_len
    );

  a_no_x_valid :
  assert property (@(posedge clk) disable iff (!checking) !$isunknown(
      {m_txn_valid, slot_release, rpt_load, rpt_abandoned}
  ))
  else $error("X on m_txn_valid, slot_release or the report events after reset");

  a_no_x_payload :
  assert property (@(posedge clk) disable iff (!checking) m_txn_valid |-> !$isunknown(
      {
        m_txn_outcome,
        m_txn_reason,
        m_txn_dir,
        m_txn_bank,
        m_txn_row_flag,
        m_txn_burst_flag,
        m_txn_end_ts
      }
  ))
  else $error("X on the report payload while m_txn_valid is high");

endmodule

bind dcm_report dcm_report_checker #(
    .PEND_DEPTH(PEND_DEPTH),
    .BA_W      (BA_W),
    .ROW_W     (ROW_W),
    .COL_W     (COL_W),
    .TS_W      (TS_W)
) u_dcm_report_checker (.*);
