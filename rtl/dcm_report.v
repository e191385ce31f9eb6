// dcm_report: picks one finished transaction per cycle (the oldest slot kept
// by a stall, else the one finishing in this cycle's step 2, else the oldest
// finished slot) and registers it onto m_txn_* under valid/ready; tells the
// queue which slot it captured.
module dcm_report #(
    parameter PEND_DEPTH = 8,
    parameter BA_W       = 4,
    parameter ROW_W      = 16,
    parameter COL_W      = 10,
    parameter TS_W       = 16
) (
    input  wire                             clk,
    input  wire                             rst_n,
    input  wire [                 TS_W-1:0] ts_now,
    input  wire [         PEND_DEPTH*2-1:0] slot_life_flat,
    input  wire [         PEND_DEPTH*4-1:0] slot_reason_flat,
    input  wire [           PEND_DEPTH-1:0] slot_dir,
    input  wire [      PEND_DEPTH*BA_W-1:0] slot_bank_flat,
    input  wire [     PEND_DEPTH*ROW_W-1:0] slot_row_flat,
    input  wire [         PEND_DEPTH*2-1:0] slot_row_res_flat,
    input  wire [     PEND_DEPTH*COL_W-1:0] slot_col_flat,
    input  wire [         PEND_DEPTH*3-1:0] slot_bl_flat,
    input  wire [         PEND_DEPTH*2-1:0] slot_burst_res_flat,
    input  wire [      PEND_DEPTH*TS_W-1:0] slot_issue_ts_flat,
    input  wire [      PEND_DEPTH*TS_W-1:0] slot_end_ts_flat,
    input  wire [PEND_DEPTH*PEND_DEPTH-1:0] slot_older_flat,
    input  wire [           PEND_DEPTH-1:0] slot_complete,
    input  wire [           PEND_DEPTH-1:0] slot_incomplete,
    output wire                             m_txn_valid,
    input  wire                             m_txn_ready,
    output wire                             m_txn_outcome,
    output wire [                      3:0] m_txn_reason,
    output wire                             m_txn_dir,
    output wire [                 BA_W-1:0] m_txn_bank,
    output wire [                ROW_W-1:0] m_txn_row,
    output wire [                      1:0] m_txn_row_flag,
    output wire [                COL_W-1:0] m_txn_col,
    output wire [                      2:0] m_txn_burst_len,
    output wire [                      1:0] m_txn_burst_flag,
    output wire [                 TS_W-1:0] m_txn_issue_ts,
    output wire [                 TS_W-1:0] m_txn_end_ts,
    output wire [           PEND_DEPTH-1:0] slot_release,
    output wire                             rpt_load,
    output wire                             rpt_abandoned
);

  `include "dcm_defs.vh"

  // Control state: reset.
  reg                               m_txn_valid_reg;
  reg                               m_txn_valid_next;

  // Report payload: loaded together with valid and read only while valid is
  // high, so it needs no reset.
  reg                               m_txn_outcome_reg;
  reg     [           REASON_W-1:0] m_txn_reason_reg;
  reg                               m_txn_dir_reg;
  reg     [               BA_W-1:0] m_txn_bank_reg;
  reg     [              ROW_W-1:0] m_txn_row_reg;
  reg     [              RES_W-1:0] m_txn_row_flag_reg;
  reg     [              COL_W-1:0] m_txn_col_reg;
  reg     [               BL_W-1:0] m_txn_burst_len_reg;
  reg     [              RES_W-1:0] m_txn_burst_flag_reg;
  reg     [               TS_W-1:0] m_txn_issue_ts_reg;
  reg     [               TS_W-1:0] m_txn_end_ts_reg;

  // Finished slots (DONE or ABANDONED at the start of the cycle). A kept slot
  // finished in step 2 while the register could not load: DONE, or abandoned
  // DATA_INCOMPLETE. The pool is the kept slots if there are any, else every
  // finished slot; its oldest is decoded per slot from the age matrix.
  wire    [         PEND_DEPTH-1:0] slot_finished;
  wire    [         PEND_DEPTH-1:0] slot_abandoned;
  wire    [         PEND_DEPTH-1:0] slot_kept;
  wire    [PEND_DEPTH*REASON_W-1:0] slot_reason_rpt;
  wire                              any_kept;
  wire    [         PEND_DEPTH-1:0] slot_pool;
  wire    [         PEND_DEPTH-1:0] slot_oldest;

  wire                              can_load;
  // Slots finishing in this cycle's step 2: a last beat or a missed beat. At
  // most one window is active, so this is one-hot or zero.
  wire    [         PEND_DEPTH-1:0] slot_now;
  wire                              any_now;
  wire                              any_complete;
  wire                              any_finished;
  wire                              bypass;
  wire                              load;

  // Two AND-OR multiplexers: one selected by the slot finishing now (late,
  // from this cycle's strobes), one by the oldest slot of the pool (from
  // registers only). The late select meets only the final 2:1 choice.
  reg                               old_abandoned;
  reg     [           REASON_W-1:0] old_reason;
  reg     [               TS_W-1:0] old_end_ts;
  reg                               old_dir;
  reg     [               BA_W-1:0] old_bank;
  reg     [              ROW_W-1:0] old_row;
  reg     [              RES_W-1:0] old_row_res;
  reg     [              COL_W-1:0] old_col;
  reg     [               BL_W-1:0] old_bl;
  reg     [              RES_W-1:0] old_burst_res;
  reg     [               TS_W-1:0] old_issue_ts;
  reg                               cpl_dir;
  reg     [               BA_W-1:0] cpl_bank;
  reg     [              ROW_W-1:0] cpl_row;
  reg     [              RES_W-1:0] cpl_row_res;
  reg     [              COL_W-1:0] cpl_col;
  reg     [               BL_W-1:0] cpl_bl;
  reg     [              RES_W-1:0] cpl_burst_res;
  reg     [               TS_W-1:0] cpl_issue_ts;

  wire                              sel_outcome;
  wire    [           REASON_W-1:0] sel_reason;
  wire    [               TS_W-1:0] sel_end_ts;
  integer                           old_slot;
  integer                           cpl_slot;

  genvar slot;
  generate
    for (slot = 0; slot < PEND_DEPTH; slot = slot + 1) begin : g_slot
      wire [LIFE_W-1:0] life = slot_life_flat[slot*LIFE_W+:LIFE_W];
      assign slot_finished[slot] = (life == LIFE_DONE) || (life == LIFE_ABANDONED);
      assign slot_abandoned[slot] = (life == LIFE_ABANDONED);
      assign slot_kept[slot] = (life == LIFE_DONE) || ((life == LIFE_ABANDONED) &&
          (slot_reason_flat[slot*REASON_W+:REASON_W] == REASON_DATA_INCOMPLETE));
      // Only an abandoned slot's reason counts: a DONE slot reports NONE.
      assign slot_reason_rpt[slot*REASON_W+:REASON_W] =
          slot_abandoned[slot] ? slot_reason_flat[slot*REASON_W+:REASON_W] : REASON_NONE;
      // Oldest: no other slot of the pool holds an earlier column command.
      assign slot_oldest[slot] = slot_pool[slot] &&
          !(|(slot_older_flat[slot*PEND_DEPTH+:PEND_DEPTH] & slot_pool));
    end
  endgenerate

  assign any_kept  = |slot_kept;
  assign slot_pool = any_kept ? slot_kept : slot_finished;

  always @* begin
    old_abandoned = 1'b0;
    old_reason    = {REASON_W{1'b0}};
    old_end_ts    = {TS_W{1'b0}};
    old_dir       = 1'b0;
    old_bank      = {BA_W{1'b0}};
    old_row       = {ROW_W{1'b0}};
    old_row_res   = {RES_W{1'b0}};
    old_col       = {COL_W{1'b0}};
    old_bl        = {BL_W{1'b0}};
    old_burst_res = {RES_W{1'b0}};
    old_issue_ts  = {TS_W{1'b0}};
    for (old_slot = 0; old_slot < PEND_DEPTH; old_slot = old_slot + 1) begin
      if (slot_oldest[old_slot]) begin
        old_abandoned = old_abandoned | slot_abandoned[old_slot];
        old_reason    = old_reason | slot_reason_rpt[old_slot*REASON_W+:REASON_W];
        old_end_ts    = old_end_ts | slot_end_ts_flat[old_slot*TS_W+:TS_W];
        old_dir       = old_dir | slot_dir[old_slot];
        old_bank      = old_bank | slot_bank_flat[old_slot*BA_W+:BA_W];
        old_row       = old_row | slot_row_flat[old_slot*ROW_W+:ROW_W];
        old_row_res   = old_row_res | slot_row_res_flat[old_slot*RES_W+:RES_W];
        old_col       = old_col | slot_col_flat[old_slot*COL_W+:COL_W];
        old_bl        = old_bl | slot_bl_flat[old_slot*BL_W+:BL_W];
        old_burst_res = old_burst_res | slot_burst_res_flat[old_slot*RES_W+:RES_W];
        old_issue_ts  = old_issue_ts | slot_issue_ts_flat[old_slot*TS_W+:TS_W];
      end
    end
  end

  always @* begin
    cpl_dir       = 1'b0;
    cpl_bank      = {BA_W{1'b0}};
    cpl_row       = {ROW_W{1'b0}};
    cpl_row_res   = {RES_W{1'b0}};
    cpl_col       = {COL_W{1'b0}};
    cpl_bl        = {BL_W{1'b0}};
    cpl_burst_res = {RES_W{1'b0}};
    cpl_issue_ts  = {TS_W{1'b0}};
    for (cpl_slot = 0; cpl_slot < PEND_DEPTH; cpl_slot = cpl_slot + 1) begin
      if (slot_now[cpl_slot]) begin
        cpl_dir       = cpl_dir | slot_dir[cpl_slot];
        cpl_bank      = cpl_bank | slot_bank_flat[cpl_slot*BA_W+:BA_W];
        cpl_row       = cpl_row | slot_row_flat[cpl_slot*ROW_W+:ROW_W];
        cpl_row_res   = cpl_row_res | slot_row_res_flat[cpl_slot*RES_W+:RES_W];
        cpl_col       = cpl_col | slot_col_flat[cpl_slot*COL_W+:COL_W];
        cpl_bl        = cpl_bl | slot_bl_flat[cpl_slot*BL_W+:BL_W];
        cpl_burst_res = cpl_burst_res | slot_burst_res_flat[cpl_slot*RES_W+:RES_W];
        cpl_issue_ts  = cpl_issue_ts | slot_issue_ts_flat[cpl_slot*TS_W+:TS_W];
      end
    end
  end

  // The output register loads when empty or when its report is taken now.
  assign can_load = !m_txn_valid_reg || m_txn_ready;
  assign slot_now = slot_complete | slot_incomplete;
  assign any_now = |slot_now;
  assign any_complete = |slot_complete;
  assign any_finished = |slot_finished;
  // No report is captured while the monitor is held in reset.
  assign load = rst_n && can_load && (any_now || any_finished);

  // Step-2 finishes are published in the order they finished: one kept by a
  // stall goes before the one finishing now, which bypasses its slot's life
  // register when nothing is kept. A missed beat takes the same route as a
  // last beat, or in a back-to-back stream it would wait behind every later
  // completion, holding its slot. Command abandons wait for a free cycle.
  assign bypass = any_now && !any_kept;
  assign sel_outcome = !bypass ? old_abandoned : any_complete ? OUTCOME_COMPLETE : OUTCOME_ABANDONED;
  assign sel_reason = !bypass ? old_reason : any_complete ? REASON_NONE : REASON_DATA_INCOMPLETE;
  assign sel_end_ts = bypass ? ts_now : old_end_ts;

  assign slot_release = (bypass ? slot_now : slot_oldest) & {PEND_DEPTH{load}};
  assign rpt_load = load;
  assign rpt_abandoned = load && (sel_outcome == OUTCOME_ABANDONED);

  always @* begin
    m_txn_valid_next = m_txn_valid_reg;
    if (can_load) begin
      m_txn_valid_next = any_now || any_finished;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      m_txn_valid_reg <= 1'b0;
    end else begin
      m_txn_valid_reg <= m_txn_valid_next;
    end
  end

  always @(posedge clk) begin
    if (load) begin
      m_txn_outcome_reg    <= sel_outcome;
      m_txn_reason_reg     <= sel_reason;
      m_txn_end_ts_reg     <= sel_end_ts;
      m_txn_dir_reg        <= bypass ? cpl_dir : old_dir;
      m_txn_bank_reg       <= bypass ? cpl_bank : old_bank;
      m_txn_row_reg        <= bypass ? cpl_row : old_row;
      m_txn_row_flag_reg   <= bypass ? cpl_row_res : old_row_res;
      m_txn_col_reg        <= bypass ? cpl_col : old_col;
      m_txn_burst_len_reg  <= bypass ? cpl_bl : old_bl;
      m_txn_burst_flag_reg <= bypass ? cpl_burst_res : old_burst_res;
      m_txn_issue_ts_reg   <= bypass ? cpl_issue_ts : old_issue_ts;
    end
  end

  assign m_txn_valid = m_txn_valid_reg;
  assign m_txn_outcome = m_txn_outcome_reg;
  assign m_txn_reason = m_txn_reason_reg;
  assign m_txn_dir = m_txn_dir_reg;
  assign m_txn_bank = m_txn_bank_reg;
  assign m_txn_row = m_txn_row_reg;
  assign m_txn_row_flag = m_txn_row_flag_reg;
  assign m_txn_col = m_txn_col_reg;
  assign m_txn_burst_len = m_txn_burst_len_reg;
  assign m_txn_burst_flag = m_txn_burst_flag_reg;
  assign m_txn_issue_ts = m_txn_issue_ts_reg;
  assign m_txn_end_ts = m_txn_end_ts_reg;

endmodule
