// dcm_data_framer: one data window per live slot (start countdown, cycles
// remaining), beat counting and completion, missed beats, orphan strobes, the
// blind interval, and the overlap verdict for this cycle's column command.
module dcm_data_framer #(
    parameter PEND_DEPTH = 8
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  dev_reset,
    input  wire                  wr_strobe,
    input  wire                  rd_strobe,
    input  wire [           1:0] mode_res,
    input  wire [PEND_DEPTH-1:0] slot_live,
    input  wire [PEND_DEPTH-1:0] slot_dir,
    input  wire [PEND_DEPTH-1:0] alloc_live,
    input  wire [           3:0] col_lat,
    input  wire [           3:0] col_cycles,
    output wire [PEND_DEPTH-1:0] slot_complete,
    output wire [PEND_DEPTH-1:0] slot_incomplete,
    output wire                  col_overlap,
    output wire                  orphan_evt,
    output wire                  unjudged_evt
);

  `include "dcm_defs.vh"

  localparam [WIN_W-1:0] WIN_ZERO = {WIN_W{1'b0}};
  localparam [WIN_W-1:0] WIN_ONE = {{(WIN_W - 1) {1'b0}}, 1'b1};
  localparam [BLIND_W-1:0] BLIND_ZERO = {BLIND_W{1'b0}};
  localparam [BLIND_W-1:0] BLIND_ONE = {{(BLIND_W - 1) {1'b0}}, 1'b1};

  // Window of each slot, relative to the current S1 cycle: the slot owns the
  // cycles from now+start to now+end. Slot s sits at bits [s*WIN_W +: WIN_W].
  // Reset although only read while the slot is LIVE: they decide completion,
  // so a netlist started from unknown values leaves reset with them known.
  reg  [PEND_DEPTH*WIN_W-1:0] win_start_reg;
  reg  [PEND_DEPTH*WIN_W-1:0] win_end_reg;
  wire [PEND_DEPTH*WIN_W-1:0] win_start_next;
  wire [PEND_DEPTH*WIN_W-1:0] win_end_next;

  // Strobe cycles left before unowned strobes are judged orphan.
  reg  [         BLIND_W-1:0] blind_reg;
  reg  [         BLIND_W-1:0] blind_next;

  // Per-slot decodes of the window registers.
  wire [      PEND_DEPTH-1:0] win_active;
  wire [      PEND_DEPTH-1:0] win_last;
  wire [      PEND_DEPTH-1:0] win_own_strobe;
  wire [      PEND_DEPTH-1:0] win_hit;
  wire [      PEND_DEPTH-1:0] live_after_strobes;

  // This cycle's column command, as offsets from now: first window cycle L,
  // last window cycle L+D-1. At allocation the registers take the offsets
  // relative to the next cycle, L-1 and L+D-2.
  wire [           WIN_W-1:0] col_first;
  wire [           WIN_W-1:0] col_last;
  wire [           WIN_W-1:0] alloc_start;
  wire [           WIN_W-1:0] alloc_end;

  wire                        wr_owned;
  wire                        rd_owned;
  wire                        strobe_unowned;
  wire                        strobe_judged;

  assign col_first   = {{(WIN_W - LAT_W) {1'b0}}, col_lat};
  assign col_last    = col_first + {{(WIN_W - DCYC_W) {1'b0}}, col_cycles} - WIN_ONE;
  assign alloc_start = col_first - WIN_ONE;
  assign alloc_end   = col_last - WIN_ONE;

  genvar slot;
  generate
    for (slot = 0; slot < PEND_DEPTH; slot = slot + 1) begin : g_slot
      wire [WIN_W-1:0] start_cur = win_start_reg[slot*WIN_W+:WIN_W];
      wire [WIN_W-1:0] end_cur = win_end_reg[slot*WIN_W+:WIN_W];
      wire             start_zero = (start_cur == WIN_ZERO);

      // The start countdown stops at 0 so the window stays active to its end.
      // A LIVE slot with end 0 is active and leaves LIVE this cycle, so the
      // end countdown never has to stop.
      assign win_start_next[slot*WIN_W+:WIN_W] = alloc_live[slot] ? alloc_start
          : (slot_live[slot] && !start_zero) ? start_cur - WIN_ONE
          : start_cur;
      assign win_end_next[slot*WIN_W+:WIN_W] = alloc_live[slot] ? alloc_end
          : slot_live[slot] ? end_cur - WIN_ONE
          : end_cur;

      assign win_active[slot] = slot_live[slot] && start_zero;
      assign win_last[slot] = (end_cur == WIN_ZERO);
      assign win_own_strobe[slot] = (slot_dir[slot] == DIR_WRITE) ? wr_strobe : rd_strobe;

      // Overlap of [L, L+D-1] with [start, end], both relative to now.
      assign win_hit[slot] = (col_first <= end_cur) && (start_cur <= col_last);
    end
  endgenerate

  // Step 2: framing is suspended during a device reset (the queue abandons
  // every LIVE slot instead). At most one window is active, so these are
  // one-hot or zero.
  assign slot_complete = dev_reset ? {PEND_DEPTH{1'b0}} : (win_active & win_own_strobe & win_last);
  assign slot_incomplete = dev_reset ? {PEND_DEPTH{1'b0}} : (win_active & ~win_own_strobe);

  // Overlap is judged against the slots still LIVE after this cycle's strobes:
  // a window finishing or missing now frees its cycles.
  assign live_after_strobes = dev_reset ? {PEND_DEPTH{1'b0}}
      : (slot_live & ~slot_complete & ~slot_incomplete);
  assign col_overlap = |(live_after_strobes & win_hit);

  // A strobe is owned only by an active window of its own direction; during a
  // device reset no window owns anything.
  assign wr_owned = |(win_active & slot_dir);
  assign rd_owned = |(win_active & ~slot_dir);
  assign strobe_unowned = dev_reset ? (wr_strobe || rd_strobe)
      : ((wr_strobe && !wr_owned) || (rd_strobe && !rd_owned));

  // Blind interval: data of UNFRAMED transactions, or of commands issued
  // before an attach or a device reset, may still arrive, so unowned strobes
  // are only counted, not reported, until the counter has run out.
  assign strobe_judged = !dev_reset && (mode_res != RES_UNKNOWN) && (blind_reg == BLIND_ZERO);
  assign orphan_evt = strobe_judged && strobe_unowned;
  assign unjudged_evt = !strobe_judged && strobe_unowned;

  always @* begin
    blind_next = blind_reg;
    if (dev_reset || (mode_res == RES_UNKNOWN)) begin
      blind_next = BLIND_CYCLES;
    end else if (blind_reg != BLIND_ZERO) begin
      blind_next = blind_reg - BLIND_ONE;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      win_start_reg <= {PEND_DEPTH{WIN_ZERO}};
      win_end_reg   <= {PEND_DEPTH{WIN_ZERO}};
      blind_reg     <= BLIND_CYCLES;
    end else begin
      win_start_reg <= win_start_next;
      win_end_reg   <= win_end_next;
      blind_reg     <= blind_next;
    end
  end

endmodule
