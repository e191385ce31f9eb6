// dcm_pend_queue_checker: bound assertions on the pending queue. Occupancy and
// overflow against the slot lives, the classification and snapshot of each
// allocation, the per-slot order of effects, the age order and the framer's
// one-hot strobe verdicts, and no X on control state once reset.
module dcm_pend_queue_checker #(
    parameter int PEND_DEPTH = 8,
    parameter int BANKS      = 16,
    parameter int BA_W       = 4,
    parameter int ROW_W      = 16,
    parameter int COL_W      = 10,
    parameter int TS_W       = 16,
    parameter int OCC_W      = 4
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             dev_reset,
    input logic [                 TS_W-1:0] ts_now,
    input logic [                      3:0] cmd_kind,
    input logic [                 BA_W-1:0] cmd_bank,
    input logic [                COL_W-1:0] cmd_col,
    input logic [                      1:0] cmd_bank_state,
    input logic [                ROW_W-1:0] cmd_bank_row,
    input logic [                      1:0] mode_res,
    input logic [                      2:0] mode_bl,
    input logic [                      3:0] mode_rl,
    input logic [                      3:0] mode_wl,
    input logic [                BANKS-1:0] abandon_banks,
    input logic [                      3:0] abandon_reason,
    input logic [           PEND_DEPTH-1:0] slot_complete,
    input logic [           PEND_DEPTH-1:0] slot_incomplete,
    input logic                             col_overlap,
    input logic [           PEND_DEPTH-1:0] slot_release,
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
    input logic [           PEND_DEPTH-1:0] slot_live,
    input logic [           PEND_DEPTH-1:0] alloc_live,
    input logic [                      3:0] col_lat,
    input logic [                      3:0] col_cycles,
    input logic                             any_live_after_strobes,
    input logic                             any_live_next,
    input logic [                OCC_W-1:0] occupancy,
    input logic                             overflow_evt,
    input logic                             conflict_evt,
    input logic                             incomplete_evt,
    input logic [                 BA_W-1:0] incomplete_bank
);

  `include "dcm_defs.vh"

  // Checker-only flop: slot state is defined from the first reset edge on.
  /* verilator lint_off PROCASSINIT */
  logic seen_reset = 1'b0;
  /* verilator lint_on PROCASSINIT */
  always_ff @(posedge clk) begin
    if (!rst_n) seen_reset <= 1'b1;
  end

  wire                   checking = rst_n && seen_reset;

  // Decodes of the registered slot state, rebuilt here from the flat ports.
  logic [PEND_DEPTH-1:0] free_mask;
  logic [PEND_DEPTH-1:0] live_mask;
  logic [PEND_DEPTH-1:0] finished_mask;
  logic [PEND_DEPTH-1:0] lowest_free;
  logic [       OCC_W:0] not_free_count;
  logic                  age_order_ok;
  logic                  reason_life_ok;
  logic                  snapshot_flags_ok;
  logic [      BA_W-1:0] missed_bank;
  always_comb begin
    free_mask = '0;
    live_mask = '0;
    finished_mask = '0;
    lowest_free = '0;
    not_free_count = '0;
    age_order_ok = 1'b1;
    reason_life_ok = 1'b1;
    snapshot_flags_ok = 1'b1;
    missed_bank = '0;
    for (int slot_idx = 0; slot_idx < PEND_DEPTH; slot_idx++) begin
      logic [  LIFE_W-1:0] life;
      logic [REASON_W-1:0] reason;
      life = slot_life_flat[slot_idx*LIFE_W+:LIFE_W];
      reason = slot_reason_flat[slot_idx*REASON_W+:REASON_W];
      free_mask[slot_idx] = (life == LIFE_FREE);
      live_mask[slot_idx] = (life == LIFE_LIVE);
      finished_mask[slot_idx] = (life == LIFE_DONE) || (life == LIFE_ABANDONED);
      if (life != LIFE_FREE) not_free_count = not_free_count + 1'b1;
      // A live or completed slot carries no reason, an abandoned one does.
      if ((life == LIFE_LIVE || life == LIFE_DONE) && reason != REASON_NONE) reason_life_ok = 1'b0;
      if (life == LIFE_ABANDONED && reason == REASON_NONE) reason_life_ok = 1'b0;
      // Rows are never CONFIG; an unknown row is 0, an unknown burst code 0.
      if (life != LIFE_FREE) begin
        if (slot_row_res_flat[slot_idx*RES_W+:RES_W] == RES_CONFIG) snapshot_flags_ok = 1'b0;
        if (slot_row_res_flat[slot_idx*RES_W+:RES_W] == RES_UNKNOWN &&
            slot_row_flat[slot_idx*ROW_W+:ROW_W] != '0)
          snapshot_flags_ok = 1'b0;
        if (slot_burst_res_flat[slot_idx*RES_W+:RES_W] == RES_UNKNOWN &&
            slot_bl_flat[slot_idx*BL_W+:BL_W] != BL_NONE)
          snapshot_flags_ok = 1'b0;
      end
      if (slot_incomplete[slot_idx])
        missed_bank = missed_bank | slot_bank_flat[slot_idx*BA_W+:BA_W];
    end
    // Lowest FREE slot, found by scanning upward.
    for (int slot_idx = PEND_DEPTH - 1; slot_idx >= 0; slot_idx--) begin
      if (free_mask[slot_idx]) lowest_free = PEND_DEPTH'(1) << slot_idx;
    end
    // Among occupied slots the age matrix is a strict total order.
    for (int row_idx = 0; row_idx < PEND_DEPTH; row_idx++) begin
      if (!free_mask[row_idx] && slot_older_flat[row_idx*PEND_DEPTH+row_idx]) age_order_ok = 1'b0;
      for (int col_idx = 0; col_idx < PEND_DEPTH; col_idx++) begin
        if (row_idx != col_idx && !free_mask[row_idx] && !free_mask[col_idx] &&
            slot_older_flat[row_idx*PEND_DEPTH+col_idx] ==
            slot_older_flat[col_idx*PEND_DEPTH+row_idx])
          age_order_ok = 1'b0;
      end
    end
  end

  // A column command acts only outside a device reset (steps 2 to 4 idle).
  wire cmd_column = !dev_reset && ((cmd_kind == CMD_READ) || (cmd_kind == CMD_WRITE));
  wire class_closed = (cmd_bank_state == BS_CLOSED);
  wire class_unframed = !class_closed && (mode_res == RES_UNKNOWN);
  wire class_conflict = !class_closed && !class_unframed && col_overlap;
  wire class_live = !class_closed && !class_unframed && !col_overlap;
  wire [REASON_W-1:0] class_reason = class_closed ? REASON_CLOSED_BANK :
      class_unframed ? REASON_UNFRAMED : class_conflict ? REASON_DATA_CONFLICT : REASON_NONE;

  // Per-slot causes of this cycle, as module-level vectors for the loop below.
  logic [PEND_DEPTH-1:0] takes_mask;
  logic [PEND_DEPTH-1:0] bank_hit_mask;
  logic [PEND_DEPTH-1:0] keeps_mask;
  always_comb begin
    for (int slot_idx = 0; slot_idx < PEND_DEPTH; slot_idx++) begin
      logic steady;
      steady = !dev_reset && live_mask[slot_idx] && !slot_complete[slot_idx] &&
          !slot_incomplete[slot_idx] && !slot_release[slot_idx];
      takes_mask[slot_idx] = cmd_column && lowest_free[slot_idx];
      bank_hit_mask[slot_idx] = steady && abandon_banks[slot_bank_flat[slot_idx*BA_W+:BA_W]];
      keeps_mask[slot_idx] = steady && !abandon_banks[slot_bank_flat[slot_idx*BA_W+:BA_W]];
    end
  end
  wire [BL_W-1:0] expect_bl = (mode_res == RES_UNKNOWN) ? BL_NONE : mode_bl;

  a_occupancy_max :
  assert property (@(posedge clk) disable iff (!checking) occupancy <= OCC_W'(PEND_DEPTH))
  else $error("occupancy %0d above PEND_DEPTH %0d", occupancy, PEND_DEPTH);

  a_occupancy_count :
  assert property (@(posedge clk) disable iff (!checking) (OCC_W + 1)'(occupancy) == not_free_count)
  else $error("occupancy %0d but %0d slots are not FREE", occupancy, not_free_count);

  a_overflow_exact :
  assert property (@(posedge clk) disable iff (!checking)
      overflow_evt == (cmd_column && free_mask == '0))
  else
    $error(
        "overflow_evt %0b, column command %0b, free mask %b", overflow_evt, cmd_column, free_mask
    );

  a_conflict_exact :
  assert property (@(posedge clk) disable iff (!checking)
      conflict_evt == (cmd_column && class_conflict))
  else $error("conflict_evt %0b does not match the classification", conflict_evt);

  a_overflow_keeps_slots :
  assert property (@(posedge clk) disable iff (!checking)
      overflow_evt && slot_release == '0 |=> occupancy == $past(
      occupancy
  ))
  else $error("a dropped column command changed occupancy");

  a_alloc_live_only_lowest :
  assert property (@(posedge clk) disable iff (!checking)
      alloc_live == ((cmd_column && class_live) ? lowest_free : '0))
  else $error("alloc_live %b, expected lowest FREE slot %b when live", alloc_live, lowest_free);

  a_reason_matches_life :
  assert property (@(posedge clk) disable iff (!checking) reason_life_ok)
  else
    $error(
        "a slot's reason does not match its life: lives %h reasons %h",
        slot_life_flat,
        slot_reason_flat
    );

  a_snapshot_flags :
  assert property (@(posedge clk) disable iff (!checking) snapshot_flags_ok)
  else $error("a slot holds a CONFIG row flag or a non-zero unknown row or burst code");

  a_age_total_order :
  assert property (@(posedge clk) disable iff (!checking) age_order_ok)
  else $error("age matrix is not a strict order over occupied slots: %h", slot_older_flat);

  a_slot_live_decode :
  assert property (@(posedge clk) disable iff (!checking) slot_live == live_mask)
  else $error("slot_live %b does not decode the lives %b", slot_live, live_mask);

  a_complete_onehot :
  assert property (@(posedge clk) disable iff (!checking) $onehot0(slot_complete))
  else $error("slot_complete not one-hot: %b", slot_complete);

  a_incomplete_onehot :
  assert property (@(posedge clk) disable iff (!checking) $onehot0(slot_incomplete))
  else $error("slot_incomplete not one-hot: %b", slot_incomplete);

  a_strobe_verdict_single :
  assert property (@(posedge clk) disable iff (!checking) $onehot0(slot_complete | slot_incomplete))
  else $error("complete %b and incomplete %b both set", slot_complete, slot_incomplete);

  a_strobe_verdict_on_live :
  assert property (@(posedge clk) disable iff (!checking)
      ((slot_complete | slot_incomplete) & ~live_mask) == '0)
  else
    $error(
        "strobe verdict on a slot not LIVE: complete %b incomplete %b live %b",
        slot_complete,
        slot_incomplete,
        live_mask
    );

  // The report takes a finished slot, or the slot finishing in this cycle's
  // step 2: its last beat or its missed beat.
  a_release_only_finished :
  assert property (@(posedge clk) disable iff (!checking) $onehot0(
      slot_release
  ) && (slot_release & ~(finished_mask | slot_complete | slot_incomplete)) == '0)
  else
    $error(
        "slot_release %b: not one slot finished %b, completing %b or missing its beat %b",
        slot_release,
        finished_mask,
        slot_complete,
        slot_incomplete
    );

  a_incomplete_event :
  assert property (@(posedge clk) disable iff (!checking)
      incomplete_evt == (slot_incomplete != '0) &&
      (!incomplete_evt || incomplete_bank == missed_bank))
  else
    $error(
        "incomplete_evt %0b bank %0d, expected bank %0d",
        incomplete_evt,
        incomplete_bank,
        missed_bank
    );

  a_live_after_strobes :
  assert property (@(posedge clk) disable iff (!checking)
      any_live_after_strobes == (!dev_reset && (live_mask & ~slot_complete & ~slot_incomplete) != '0))
  else $error("any_live_after_strobes %0b wrong", any_live_after_strobes);

  a_live_next_lands :
  assert property (@(posedge clk) disable iff (!checking) 1'b1 |=> (live_mask != '0) == $past(
      any_live_next
  ))
  else $error("any_live_next did not predict the next cycle's LIVE slots");

  a_col_lat :
  assert property (@(posedge clk) disable iff (!checking)
      col_lat == ((cmd_kind == CMD_WRITE) ? mode_wl : mode_rl))
  else $error("col_lat %0d wrong", col_lat);

  // The queue sizes windows from the mode in force with no guard of its own:
  // the mode state guarantees legal fields whenever the mode is not UNKNOWN.
  a_mode_in_force_legal :
  assert property (@(posedge clk) disable iff (!checking)
      (mode_res != RES_UNKNOWN) |-> (mode_bl inside {[BL_MIN : BL_MAX]}) && (mode_rl >= RL_MIN)
      && (mode_wl >= WL_MIN))
  else
    $error(
        "mode in force with reserved fields: burst %0d read %0d write %0d",
        mode_bl,
        mode_rl,
        mode_wl
    );

  a_col_cycles :
  assert property (@(posedge clk) disable iff (!checking)
      col_cycles == ((mode_bl >= BL_MIN && mode_bl <= BL_MAX) ? 4'(1 << (mode_bl - 1)) : 4'd0))
  else $error("col_cycles %0d wrong for burst code %0d", col_cycles, mode_bl);

  // Per-slot properties read the flat ports and module-level vectors only: a
  // net declared inside a generate loop and used in $past or in the
  // antecedent of |=> is mis-sampled by Verilator 5.052.
  genvar slot;
  generate
    for (slot = 0; slot < PEND_DEPTH; slot++) begin : g_slot
      a_alloc_class :
      assert property (@(posedge clk) disable iff (!checking)
          takes_mask[slot] |=> slot_life_flat[slot*LIFE_W+:LIFE_W] ==
          ($past(
          class_live
      ) ? LIFE_LIVE : LIFE_ABANDONED) && slot_reason_flat[slot*REASON_W+:REASON_W] == $past(
          class_reason
      ))
      else
        $error(
            "slot %0d allocated with life %0d reason %0d against the classification",
            slot,
            slot_life_flat[slot*LIFE_W+:LIFE_W],
            slot_reason_flat[slot*REASON_W+:REASON_W]
        );

      a_alloc_snapshot :
      assert property (@(posedge clk) disable iff (!checking)
          takes_mask[slot] |=> slot_dir[slot] == $past(
          cmd_kind == CMD_WRITE
      ) && slot_bank_flat[slot*BA_W+:BA_W] == $past(
          cmd_bank
      ) && slot_col_flat[slot*COL_W+:COL_W] == $past(
          cmd_col
      ) && slot_issue_ts_flat[slot*TS_W+:TS_W] == $past(
          ts_now
      ) && slot_burst_res_flat[slot*RES_W+:RES_W] == $past(
          mode_res
      ) && slot_bl_flat[slot*BL_W+:BL_W] == $past(
          expect_bl
      ))
      else $error("slot %0d snapshot does not match its column command", slot);

      // UNKNOWN is never published as a known row.
      a_alloc_row_known_only_open :
      assert property (@(posedge clk) disable iff (!checking) takes_mask[slot] |=> ($past(
          cmd_bank_state
      ) == BS_OPEN) ? (slot_row_res_flat[slot*RES_W+:RES_W] == RES_KNOWN &&
                       slot_row_flat[slot*ROW_W+:ROW_W] == $past(
          cmd_bank_row
      )) : (slot_row_res_flat[slot*RES_W+:RES_W] == RES_UNKNOWN &&
            slot_row_flat[slot*ROW_W+:ROW_W] == '0))
      else
        $error(
            "slot %0d row flag %0d from bank state %0d",
            slot,
            slot_row_res_flat[slot*RES_W+:RES_W],
            $past(
                cmd_bank_state
            )
        );

      a_alloc_at_once_stamp :
      assert property (@(posedge clk) disable iff (!checking)
          takes_mask[slot] && !class_live |=> slot_end_ts_flat[slot*TS_W+:TS_W] == $past(
          ts_now
      ))
      else $error("slot %0d published at once without its end stamp", slot);

      a_free_stays_free :
      assert property (@(posedge clk) disable iff (!checking)
          free_mask[slot] && !takes_mask[slot] |=> free_mask[slot])
      else $error("slot %0d left FREE without an allocation", slot);

      a_release_frees :
      assert property (@(posedge clk) disable iff (!checking)
          slot_release[slot] |=> free_mask[slot])
      else $error("slot %0d released but not FREE", slot);

      a_finished_holds :
      assert property (@(posedge clk) disable iff (!checking)
          finished_mask[slot] && !slot_release[slot] |=>
          $stable(
          slot_life_flat[slot*LIFE_W+:LIFE_W]
      ) && $stable(
          slot_reason_flat[slot*REASON_W+:REASON_W]
      ) && $stable(
          slot_end_ts_flat[slot*TS_W+:TS_W]
      ))
      else $error("finished slot %0d changed before its report was taken", slot);

      a_dev_reset_abandons :
      assert property (@(posedge clk) disable iff (!checking)
          dev_reset && live_mask[slot] && !slot_release[slot] |=>
          slot_life_flat[slot*LIFE_W+:LIFE_W] == LIFE_ABANDONED &&
          slot_reason_flat[slot*REASON_W+:REASON_W] == REASON_DEVICE_RESET &&
          slot_end_ts_flat[slot*TS_W+:TS_W] == $past(
          ts_now
      ))
      else $error("slot %0d not abandoned by the device reset", slot);

      a_complete_done :
      assert property (@(posedge clk) disable iff (!checking)
          !dev_reset && slot_complete[slot] && !slot_release[slot] |=>
          slot_life_flat[slot*LIFE_W+:LIFE_W] == LIFE_DONE &&
          slot_end_ts_flat[slot*TS_W+:TS_W] == $past(
          ts_now
      ))
      else $error("slot %0d completed but not DONE", slot);

      a_incomplete_abandons :
      assert property (@(posedge clk) disable iff (!checking)
          !dev_reset && slot_incomplete[slot] && !slot_complete[slot] && !slot_release[slot] |=>
          slot_life_flat[slot*LIFE_W+:LIFE_W] == LIFE_ABANDONED &&
          slot_reason_flat[slot*REASON_W+:REASON_W] == REASON_DATA_INCOMPLETE &&
          slot_end_ts_flat[slot*TS_W+:TS_W] == $past(
          ts_now
      ))
      else $error("slot %0d missed a beat but not abandoned DATA_INCOMPLETE", slot);

      a_bank_abandons :
      assert property (@(posedge clk) disable iff (!checking)
          bank_hit_mask[slot] |=> slot_life_flat[slot*LIFE_W+:LIFE_W] == LIFE_ABANDONED &&
          slot_reason_flat[slot*REASON_W+:REASON_W] == $past(
          abandon_reason
      ) && slot_end_ts_flat[slot*TS_W+:TS_W] == $past(
          ts_now
      ))
      else $error("slot %0d on an abandoned bank not abandoned with the command's reason", slot);

      a_live_stays_live :
      assert property (@(posedge clk) disable iff (!checking) keeps_mask[slot] |=> live_mask[slot])
      else $error("slot %0d left LIVE without a cause", slot);
    end
  endgenerate

  a_no_x_control :
  assert property (@(posedge clk) disable iff (!checking) !$isunknown(
      {slot_life_flat, slot_reason_flat, slot_older_flat, occupancy}
  ))
  else $error("X on slot lives, reasons, age matrix or occupancy after reset");

  a_no_x_events :
  assert property (@(posedge clk) disable iff (!checking) !$isunknown(
      {
        slot_live,
        alloc_live,
        any_live_after_strobes,
        any_live_next,
        overflow_evt,
        conflict_evt,
        incomplete_evt
      }
  ))
  else $error("X on the queue's control outputs after reset");

endmodule

bind dcm_pend_queue dcm_pend_queue_checker #(
    .PEND_DEPTH(PEND_DEPTH),
    .BANKS     (BANKS),
    .BA_W      (BA_W),
    .ROW_W     (ROW_W),
    .COL_W     (COL_W),
    .TS_W      (TS_W),
    .OCC_W     (OCC_W)
) u_dcm_pend_queue_checker (.*);
