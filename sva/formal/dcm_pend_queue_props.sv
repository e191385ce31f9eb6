// dcm_pend_queue_props: one-expression properties of the pending queue for
// SymbiYosys, with assumptions for what the framer and the report guarantee
// on the queue's inputs. Each names the checker property it mirrors.
module dcm_pend_queue_props #(
    parameter int PEND_DEPTH = 8,
    parameter int BANKS      = 16,
    parameter int OCC_W      = 4
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    dev_reset,
    input logic [             3:0] cmd_kind,
    input logic [             1:0] cmd_bank_state,
    input logic [       BANKS-1:0] abandon_banks,
    input logic [             3:0] abandon_reason,
    input logic [  PEND_DEPTH-1:0] slot_complete,
    input logic [  PEND_DEPTH-1:0] slot_incomplete,
    input logic [  PEND_DEPTH-1:0] slot_release,
    input logic [PEND_DEPTH*2-1:0] slot_life_flat,
    input logic [PEND_DEPTH*4-1:0] slot_reason_flat,
    input logic [PEND_DEPTH*2-1:0] slot_row_res_flat,
    input logic [             1:0] mode_res,
    input logic [             2:0] mode_bl,
    input logic [             3:0] mode_rl,
    input logic [             3:0] mode_wl,
    input logic                    col_overlap,
    input logic [  PEND_DEPTH-1:0] slot_live,
    input logic [  PEND_DEPTH-1:0] alloc_live,
    input logic [             3:0] col_lat,
    input logic [             3:0] col_cycles,
    input logic [       OCC_W-1:0] occupancy,
    input logic                    overflow_evt
);

  `include "dcm_defs.vh"

  // Formal-only flops: the first cycle is a monitor reset, and the previous
  // cycle's values stand in for $past in one-expression properties.
  /* verilator lint_off PROCASSINIT */
  logic                    init_reg = 1'b1;
  logic                    past_chk_reg = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic   [PEND_DEPTH-1:0] past_free_reg;
  logic   [      BS_W-1:0] past_bank_state_reg;
  logic                    past_rst_n_reg;
  logic   [PEND_DEPTH-1:0] past_may_live_reg;
  logic   [PEND_DEPTH-1:0] past_release_reg;

  logic   [PEND_DEPTH-1:0] free_mask;
  logic   [PEND_DEPTH-1:0] live_mask;
  logic   [PEND_DEPTH-1:0] finished_mask;
  logic   [       OCC_W:0] not_free_count;
  logic                    reasons_ok;
  integer                  slot_idx;

  // One-hot or zero is written as x & (x - 1) == 0 (read_slang takes no $onehot0).
  wire    [PEND_DEPTH-1:0] verdict = slot_complete | slot_incomplete;

  always_comb begin
    not_free_count = '0;
    reasons_ok = 1'b1;
    for (slot_idx = 0; slot_idx < PEND_DEPTH; slot_idx++) begin
      free_mask[slot_idx] = slot_life_flat[slot_idx*LIFE_W+:LIFE_W] == LIFE_FREE;
      live_mask[slot_idx] = slot_life_flat[slot_idx*LIFE_W+:LIFE_W] == LIFE_LIVE;
      finished_mask[slot_idx] = slot_life_flat[slot_idx*LIFE_W+:LIFE_W] >= LIFE_DONE;
      not_free_count = not_free_count + {{OCC_W{1'b0}}, !free_mask[slot_idx]};
      if ((slot_life_flat[slot_idx*LIFE_W+:LIFE_W] == LIFE_ABANDONED) &&
          (slot_reason_flat[slot_idx*REASON_W+:REASON_W] == REASON_NONE)) begin
        reasons_ok = 1'b0;
      end
      if ((slot_life_flat[slot_idx*LIFE_W+:LIFE_W] == LIFE_DONE) &&
          (slot_reason_flat[slot_idx*REASON_W+:REASON_W] != REASON_NONE)) begin
        reasons_ok = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    init_reg            <= 1'b0;
    past_chk_reg        <= !init_reg && rst_n;
    past_free_reg       <= free_mask;
    past_bank_state_reg <= cmd_bank_state;
    past_rst_n_reg      <= rst_n;
    past_may_live_reg   <= (dev_reset ? '0 : (live_mask & ~verdict)) | alloc_live;
    past_release_reg    <= slot_release;
  end

  wire cmd_is_col = !dev_reset && ((cmd_kind == CMD_READ) || (cmd_kind == CMD_WRITE));
  // Slots that left FREE at the last edge: the allocations of the last cycle.
  wire [PEND_DEPTH-1:0] allocated = past_free_reg & ~free_mask;

  // What the framer guarantees (dcm_data_framer_props): strobe verdicts are
  // one-hot or zero, only on LIVE slots, and none during a device reset.
  always_comb begin
    if (init_reg) assume (!rst_n);
    assume (((verdict & (verdict - 1'b1)) == '0));
    assume (((slot_complete | slot_incomplete) & ~live_mask) == '0);
    assume (!dev_reset || ((slot_complete | slot_incomplete) == '0));
  end

  // What the report guarantees: at most one release, of a finished slot or of
  // the slot finishing now (its last beat or its missed beat).
  always_comb begin
    assume (((slot_release & (slot_release - 1'b1)) == '0));
    assume ((slot_release & ~(finished_mask | slot_complete | slot_incomplete)) == '0);
  end

  // What the bank tracker guarantees (dcm_bank_tracker_props): an
  // abandonment always carries a reason.
  always_comb begin
    assume ((abandon_banks == '0) || (abandon_reason != REASON_NONE));
  end

  // What the mode state guarantees (dcm_mode_state_props): a mode in force
  // has a legal burst code and latencies.
  always_comb begin
    assume ((mode_res == RES_UNKNOWN) || ((mode_bl >= BL_MIN) && (mode_bl <= BL_MAX) &&
        (mode_rl >= RL_MIN) && (mode_wl >= WL_MIN)));
  end

  // What the framer assumes of the queue (dcm_data_framer_props), proved here.
  wire col_cycles_legal = (col_cycles == 4'd1) || (col_cycles == 4'd2) || (col_cycles == 4'd4) ||
      (col_cycles == 4'd8);

  // Mirrors the framer checker's a_alloc_onehot and a_alloc_not_live, and
  // a_alloc_class (a LIVE allocation needs no overlap and a known mode).
  a_alloc_live_sound :
  assert property (@(posedge clk) init_reg || !rst_n ||
      (((alloc_live & (alloc_live - 1'b1)) == '0) && ((alloc_live & slot_live) == '0) &&
      ((alloc_live == '0) || (!dev_reset && !col_overlap && (col_lat != 4'd0) &&
      col_cycles_legal))));

  // Mirrors a_slot_live_decode and a_live_next_lands: a slot is LIVE only
  // after a LIVE allocation, and leaves LIVE on its strobe verdict, on a
  // device reset and on a monitor reset.
  a_live_only_by_alloc :
  assert property (@(posedge clk) init_reg || (slot_live == live_mask) &&
      (past_rst_n_reg ? ((live_mask & ~past_may_live_reg) == '0) : (live_mask == '0)));

  // Mirrors a_occupancy_max.
  a_occupancy_max :
  assert property (@(posedge clk) init_reg || !rst_n || (occupancy <= OCC_W'(PEND_DEPTH)));

  // Mirrors a_occupancy_count.
  a_occupancy_count :
  assert property (@(posedge clk) init_reg || !rst_n || ({1'b0, occupancy} == not_free_count));

  // Mirrors a_overflow_exact.
  a_overflow_exact :
  assert property (@(posedge clk) init_reg || !rst_n ||
      (overflow_evt == (cmd_is_col && (free_mask == '0))));

  // Mirrors a_alloc_live_only_lowest in part: at most one slot leaves FREE
  // per cycle.
  a_one_alloc :
  assert property (@(posedge clk) !past_chk_reg || ((allocated & (allocated - 1'b1)) == '0));

  // Mirrors a_release_frees: a released slot is FREE next cycle, whatever
  // else happened to it in that cycle (a last beat or a missed beat too).
  a_release_frees :
  assert property (@(posedge clk) !past_chk_reg || ((past_release_reg & ~free_mask) == '0));

  // Mirrors a_reason_matches_life in part: ABANDONED always with a reason,
  // DONE never with one. The report relies on it.
  a_reason_matches_life :
  assert property (@(posedge clk) init_reg || !rst_n || reasons_ok);

  genvar slot;
  generate
    for (slot = 0; slot < PEND_DEPTH; slot++) begin : g_slot
      // Mirrors a_alloc_row_known_only_open.
      a_row_known_only_open :
      assert property (@(posedge clk) !past_chk_reg || !allocated[slot] ||
          (slot_row_res_flat[slot*RES_W+:RES_W] != RES_KNOWN) || (past_bank_state_reg == BS_OPEN));
    end
  endgenerate

endmodule

bind dcm_pend_queue dcm_pend_queue_props #(
    .PEND_DEPTH(PEND_DEPTH),
    .BANKS(BANKS),
    .OCC_W(OCC_W)
) u_dcm_pend_queue_props (.*);
