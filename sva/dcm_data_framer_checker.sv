// dcm_data_framer_checker: bound assertions on the data framer. Window
// exclusivity, one-hot completion and missed-beat flags, the orphan / unjudged
// split and the blind interval, and the window geometry set at allocation.
module dcm_data_framer_checker #(
    parameter PEND_DEPTH = 8
) (
    clk,
    rst_n,
    dev_reset,
    wr_strobe,
    rd_strobe,
    mode_res,
    slot_live,
    slot_dir,
    alloc_live,
    col_lat,
    col_cycles,
    slot_complete,
    slot_incomplete,
    col_overlap,
    orphan_evt,
    unjudged_evt,
    win_active,
    win_start_reg,
    win_end_reg,
    blind_reg
);

  // The constants header declares every project constant; the checker uses a few.
  `include "dcm_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic dev_reset;
  input logic wr_strobe;
  input logic rd_strobe;
  input logic [RES_W-1:0] mode_res;
  input logic [PEND_DEPTH-1:0] slot_live;
  input logic [PEND_DEPTH-1:0] slot_dir;
  input logic [PEND_DEPTH-1:0] alloc_live;
  input logic [LAT_W-1:0] col_lat;
  input logic [DCYC_W-1:0] col_cycles;
  input logic [PEND_DEPTH-1:0] slot_complete;
  input logic [PEND_DEPTH-1:0] slot_incomplete;
  input logic col_overlap;
  input logic orphan_evt;
  input logic unjudged_evt;
  input logic [PEND_DEPTH-1:0] win_active;
  input logic [PEND_DEPTH*WIN_W-1:0] win_start_reg;
  input logic [PEND_DEPTH*WIN_W-1:0] win_end_reg;
  input logic [BLIND_W-1:0] blind_reg;

  wire any_strobe = wr_strobe || rd_strobe;

  // Latency and data phase of the previous cycle's column command, widened to
  // the window registers.
  logic [WIN_W-1:0] past_col_lat;
  logic [WIN_W-1:0] past_col_cycles;
  always_ff @(posedge clk) begin
    past_col_lat    <= WIN_W'(col_lat);
    past_col_cycles <= WIN_W'(col_cycles);
  end

  // Overlap is refused at allocation, so strobe ownership is never ambiguous.
  a_one_active_window :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(win_active))
  else $error("dcm_data_framer: more than one active window: %b", win_active);

  a_complete_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(slot_complete))
  else $error("dcm_data_framer: slot_complete not one-hot: %b", slot_complete);

  a_incomplete_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(slot_incomplete))
  else $error("dcm_data_framer: slot_incomplete not one-hot: %b", slot_incomplete);

  a_complete_xor_incomplete :
  assert property (@(posedge clk) disable iff (!rst_n) !((|slot_complete) && (|slot_incomplete)))
  else
    $error(
        "dcm_data_framer: completion %b and missed beat %b in one cycle",
        slot_complete,
        slot_incomplete
    );

  a_flags_only_on_active :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((slot_complete | slot_incomplete) & ~win_active) == '0)
  else
    $error(
        "dcm_data_framer: completion %b / missed beat %b outside active window %b",
        slot_complete,
        slot_incomplete,
        win_active
    );

  a_no_framing_in_dev_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
      dev_reset |-> (slot_complete == '0) && (slot_incomplete == '0))
  else $error("dcm_data_framer: a window was framed during device reset");

  a_orphan_unjudged_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(orphan_evt && unjudged_evt))
  else $error("dcm_data_framer: orphan_evt and unjudged_evt together");

  a_no_orphan_dev_reset :
  assert property (@(posedge clk) disable iff (!rst_n) dev_reset |-> !orphan_evt)
  else $error("dcm_data_framer: orphan judged during device reset");

  a_no_orphan_mode_unknown :
  assert property (@(posedge clk) disable iff (!rst_n) (mode_res == RES_UNKNOWN) |-> !orphan_evt)
  else $error("dcm_data_framer: orphan judged while the mode is UNKNOWN");

  a_no_orphan_blind :
  assert property (@(posedge clk) disable iff (!rst_n) (blind_reg != '0) |-> !orphan_evt)
  else $error("dcm_data_framer: orphan judged inside the blind interval (%0d)", blind_reg);

  // An event needs a strobe; a strobe with no window at all is always
  // accounted for as one or the other.
  a_unowned_needs_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) (orphan_evt || unjudged_evt) |-> any_strobe)
  else $error("dcm_data_framer: unowned event without a strobe");

  a_unowned_accounted :
  assert property (@(posedge clk) disable iff (!rst_n)
      any_strobe && (win_active == '0) |-> orphan_evt || unjudged_evt)
  else $error("dcm_data_framer: strobe with no active window neither orphan nor unjudged");

  a_blind_reload :
  assert property (@(posedge clk) disable iff (!rst_n)
      dev_reset || (mode_res == RES_UNKNOWN) |=> blind_reg == BLIND_CYCLES)
  else $error("dcm_data_framer: blind counter not reloaded (%0d)", blind_reg);

  a_alloc_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(alloc_live))
  else $error("dcm_data_framer: alloc_live not one-hot: %b", alloc_live);

  a_alloc_not_live :
  assert property (@(posedge clk) disable iff (!rst_n) (alloc_live & slot_live) == '0)
  else
    $error("dcm_data_framer: slot allocated while LIVE: alloc %b live %b", alloc_live, slot_live);

  a_no_overlap_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) (slot_live == '0) |-> !col_overlap)
  else $error("dcm_data_framer: overlap reported with no LIVE slot");

  genvar slot;
  generate
    for (slot = 0; slot < PEND_DEPTH; slot = slot + 1) begin : g_slot
      wire [WIN_W-1:0] start_cur = win_start_reg[slot*WIN_W+:WIN_W];
      wire [WIN_W-1:0] end_cur = win_end_reg[slot*WIN_W+:WIN_W];

      a_start_not_after_end :
      assert property (@(posedge clk) disable iff (!rst_n) slot_live[slot] |-> start_cur <= end_cur)
      else $error("dcm_data_framer: slot %0d start %0d after end %0d", slot, start_cur, end_cur);

      // The window opens L cycles after the column command and lasts D cycles.
      a_alloc_geometry :
      assert property (@(posedge clk) disable iff (!rst_n)
          alloc_live[slot] |=> (start_cur == past_col_lat - 1'b1)
              && (end_cur - start_cur == past_col_cycles - 1'b1))
      else
        $error(
            "dcm_data_framer: slot %0d window [%0d, %0d] after allocation with L=%0d D=%0d",
            slot,
            start_cur,
            end_cur,
            past_col_lat,
            past_col_cycles
        );

      // The last cycle of an active window always resolves the transaction.
      a_last_cycle_resolves :
      assert property (@(posedge clk) disable iff (!rst_n)
          win_active[slot] && (end_cur == '0) && !dev_reset
          |-> slot_complete[slot] || slot_incomplete[slot])
      else $error("dcm_data_framer: slot %0d reached the end of its window unresolved", slot);

      a_missing_own_strobe :
      assert property (@(posedge clk) disable iff (!rst_n)
          win_active[slot] && !dev_reset
          && !((slot_dir[slot] == DIR_WRITE) ? wr_strobe : rd_strobe)
          |-> slot_incomplete[slot])
      else $error("dcm_data_framer: slot %0d missed its strobe without a missed beat", slot);
    end
  endgenerate

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {slot_complete, slot_incomplete, col_overlap, orphan_evt, unjudged_evt}
  ))
  else $error("dcm_data_framer: unknown value on an output");

endmodule

bind dcm_data_framer dcm_data_framer_checker #(
    .PEND_DEPTH(PEND_DEPTH)
) u_dcm_data_framer_checker (.*);
