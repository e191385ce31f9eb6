// dcm_data_framer_props: one-expression properties of the data framer for
// SymbiYosys, with assumptions for what the pending queue guarantees on the
// framer's inputs. Each names the checker property it mirrors.
module dcm_data_framer_props #(
    parameter int PEND_DEPTH = 8
) (
    clk,
    rst_n,
    dev_reset,
    slot_live,
    alloc_live,
    col_lat,
    col_cycles,
    slot_complete,
    slot_incomplete,
    col_overlap,
    win_active,
    win_start_reg,
    win_end_reg
);

  // The window width comes from the constants header, so the ports are
  // declared after it.
  `include "dcm_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic dev_reset;
  input logic [PEND_DEPTH-1:0] slot_live;
  input logic [PEND_DEPTH-1:0] alloc_live;
  input logic [3:0] col_lat;
  input logic [3:0] col_cycles;
  input logic [PEND_DEPTH-1:0] slot_complete;
  input logic [PEND_DEPTH-1:0] slot_incomplete;
  input logic col_overlap;
  input logic [PEND_DEPTH-1:0] win_active;
  input logic [PEND_DEPTH*WIN_W-1:0] win_start_reg;
  input logic [PEND_DEPTH*WIN_W-1:0] win_end_reg;

  // Formal-only flops: the first cycle is a monitor reset, and the previous
  // cycle's values stand in for $past in one-expression properties.
  /* verilator lint_off PROCASSINIT */
  logic init_reg = 1'b1;
  /* verilator lint_on PROCASSINIT */
  logic past_rst_n_reg;
  logic [PEND_DEPTH-1:0] past_may_live_reg;

  // One-hot or zero is written as x & (x - 1) == 0 (read_slang takes no $onehot0).
  wire [PEND_DEPTH-1:0] verdict = slot_complete | slot_incomplete;
  wire                   col_cycles_legal = (col_cycles == 4'd1) || (col_cycles == 4'd2) ||
      (col_cycles == 4'd4) || (col_cycles == 4'd8);

  always_ff @(posedge clk) begin
    init_reg          <= 1'b0;
    past_rst_n_reg    <= rst_n;
    // A slot may be LIVE next cycle only if it stays LIVE after this cycle's
    // strobes or is allocated LIVE now.
    past_may_live_reg <= (dev_reset ? '0 : (slot_live & ~verdict)) | alloc_live;
  end

  // What the pending queue guarantees (its a_alloc_live_sound and
  // a_live_only_by_alloc, proved in dcm_pend_queue_props): one LIVE
  // allocation at most, into a slot not LIVE, never during a device reset or
  // against an overlap, with the latency and data cycles of a known mode
  // (latency 1 or more, 1, 2, 4 or 8 data cycles); a slot becomes LIVE only
  // by that allocation; nothing is LIVE after a monitor reset.
  always_comb begin
    if (init_reg) assume (!rst_n);
    assume ((alloc_live & (alloc_live - 1'b1)) == '0);
    assume ((alloc_live & slot_live) == '0);
    assume (!dev_reset || (alloc_live == '0));
    assume (!col_overlap || (alloc_live == '0));
    assume ((alloc_live == '0) || ((col_lat != 4'd0) && col_cycles_legal));
    assume (init_reg || !past_rst_n_reg || ((slot_live & ~past_may_live_reg) == '0));
    assume (init_reg || past_rst_n_reg || (slot_live == '0));
  end

  // Mirrors a_one_active_window.
  a_one_active_window :
  assert property (@(posedge clk) init_reg || !rst_n || ((win_active & (win_active - 1'b1)) == '0));

  // Mirrors a_complete_onehot.
  a_complete_onehot :
  assert property (@(posedge clk) init_reg || !rst_n ||
      ((slot_complete & (slot_complete - 1'b1)) == '0));

  // Mirrors a_incomplete_onehot.
  a_incomplete_onehot :
  assert property (@(posedge clk) init_reg || !rst_n ||
      ((slot_incomplete & (slot_incomplete - 1'b1)) == '0));

  // Mirrors a_complete_xor_incomplete.
  a_complete_xor_incomplete :
  assert property (@(posedge clk) init_reg || !rst_n ||
      !((slot_complete != '0) && (slot_incomplete != '0)));

  // Window invariants that make the exclusivity inductive.
  genvar slot;
  genvar other;
  generate
    for (slot = 0; slot < PEND_DEPTH; slot++) begin : g_slot
      wire [WIN_W-1:0] start_cur = win_start_reg[slot*WIN_W+:WIN_W];
      wire [WIN_W-1:0] end_cur = win_end_reg[slot*WIN_W+:WIN_W];

      // Mirrors a_start_not_after_end.
      a_start_not_after_end :
      assert property (@(posedge clk) init_reg || !rst_n || !slot_live[slot] ||
          (start_cur <= end_cur));

      for (other = slot + 1; other < PEND_DEPTH; other++) begin : g_other
        wire [WIN_W-1:0] other_start = win_start_reg[other*WIN_W+:WIN_W];
        wire [WIN_W-1:0] other_end = win_end_reg[other*WIN_W+:WIN_W];

        // Two LIVE windows never share a cycle; the concurrent twin is
        // a_one_active_window, which this implies.
        a_windows_disjoint :
        assert property (@(posedge clk) init_reg || !rst_n || !slot_live[slot] ||
            !slot_live[other] || (end_cur < other_start) || (other_end < start_cur));
      end
    end
  endgenerate

endmodule

bind dcm_data_framer dcm_data_framer_props #(.PEND_DEPTH(PEND_DEPTH)) u_dcm_data_framer_props (.*);
