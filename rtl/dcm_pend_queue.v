// dcm_pend_queue: PEND_DEPTH transaction slots in flops. Allocates column
// commands in issue order, snapshots their fields, keeps each slot's life and
// age order, applies abandonment and counts overflow.
module dcm_pend_queue #(
    parameter PEND_DEPTH = 8,
    parameter BANKS      = 16,
    parameter BA_W       = 4,
    parameter ROW_W      = 16,
    parameter COL_W      = 10,
    parameter TS_W       = 16,
    parameter OCC_W      = 4
) (
    input  wire                             clk,
    input  wire                             rst_n,
    input  wire                             dev_reset,
    input  wire [                 TS_W-1:0] ts_now,
    input  wire [                      3:0] cmd_kind,
    input  wire [                 BA_W-1:0] cmd_bank,
    input  wire [                COL_W-1:0] cmd_col,
    input  wire [                      1:0] cmd_bank_state,
    input  wire [                ROW_W-1:0] cmd_bank_row,
    input  wire [                      1:0] mode_res,
    input  wire [                      2:0] mode_bl,
    input  wire [                      3:0] mode_rl,
    input  wire [                      3:0] mode_wl,
    input  wire [                BANKS-1:0] abandon_banks,
    input  wire [                      3:0] abandon_reason,
    input  wire [           PEND_DEPTH-1:0] slot_complete,
    input  wire [           PEND_DEPTH-1:0] slot_incomplete,
    input  wire                             col_overlap,
    input  wire [           PEND_DEPTH-1:0] slot_release,
    output wire [         PEND_DEPTH*2-1:0] slot_life_flat,
    output wire [         PEND_DEPTH*4-1:0] slot_reason_flat,
    output wire [           PEND_DEPTH-1:0] slot_dir,
    output wire [      PEND_DEPTH*BA_W-1:0] slot_bank_flat,
    output wire [     PEND_DEPTH*ROW_W-1:0] slot_row_flat,
    output wire [         PEND_DEPTH*2-1:0] slot_row_res_flat,
    output wire [     PEND_DEPTH*COL_W-1:0] slot_col_flat,
    output wire [         PEND_DEPTH*3-1:0] slot_bl_flat,
    output wire [         PEND_DEPTH*2-1:0] slot_burst_res_flat,
    output wire [      PEND_DEPTH*TS_W-1:0] slot_issue_ts_flat,
    output wire [      PEND_DEPTH*TS_W-1:0] slot_end_ts_flat,
    output wire [PEND_DEPTH*PEND_DEPTH-1:0] slot_older_flat,
    output wire [           PEND_DEPTH-1:0] slot_live,
    output wire [           PEND_DEPTH-1:0] alloc_live,
    output wire [                      3:0] col_lat,
    output wire [                      3:0] col_cycles,
    output wire                             any_live_after_strobes,
    output wire                             any_live_next,
    output wire [                OCC_W-1:0] occupancy,
    output wire                             overflow_evt,
    output wire                             conflict_evt,
    output wire                             incomplete_evt,
    output wire [                 BA_W-1:0] incomplete_bank
);

  `include "dcm_defs.vh"

  // Occupancy steps by at most one allocation and one release per cycle.
  localparam [OCC_W-1:0] OCC_ONE = {{(OCC_W - 1) {1'b0}}, 1'b1};
  // Data cycles of the shortest burst; longer bursts shift it left.
  localparam [DCYC_W-1:0] DCYC_ONE = {{(DCYC_W - 1) {1'b0}}, 1'b1};

  reg [OCC_W-1:0] occupancy_reg;
  reg [OCC_W-1:0] occupancy_next;

  // Per-slot decodes and events, gathered over the slots below.
  wire [PEND_DEPTH-1:0] slot_free;
  wire [PEND_DEPTH-1:0] slot_occupied;
  // LIVE after this cycle's strobes (step 2).
  wire [PEND_DEPTH-1:0] slot_live_after_strobes;
  // LIVE after this cycle's strobes and command (steps 2 and 3).
  wire [PEND_DEPTH-1:0] slot_stays_live;
  // One-hot: the lowest FREE slot, when a column command takes it.
  wire [PEND_DEPTH-1:0] alloc_onehot;
  // Bank of a missed beat, per slot (zero elsewhere), and their OR.
  wire [PEND_DEPTH*BA_W-1:0] incomplete_bank_terms;
  reg [BA_W-1:0] incomplete_bank_or;
  integer bank_slot;

  // Classification of this cycle's column command, in the specification's
  // order: no free slot, CLOSED bank, UNKNOWN mode, window overlap, live.
  wire cmd_is_col;
  wire cmd_is_write;
  wire any_free;
  wire alloc_any;
  wire bank_closed;
  wire bank_open;
  wire mode_unknown;
  wire alloc_is_live;
  wire [LIFE_W-1:0] alloc_life;
  reg [REASON_W-1:0] alloc_reason;
  wire [ROW_W-1:0] alloc_row;
  wire [RES_W-1:0] alloc_row_res;
  wire [BL_W-1:0] alloc_bl;
  wire any_release;

  // The decoder shows DESELECT during a device reset; the gate keeps the
  // queue from acting on a command then even if it did not.
  assign cmd_is_col = !dev_reset && ((cmd_kind == CMD_READ) || (cmd_kind == CMD_WRITE));
  assign cmd_is_write = (cmd_kind == CMD_WRITE);
  assign any_free = |slot_free;
  assign alloc_any = cmd_is_col && any_free;
  assign bank_closed = (cmd_bank_state == BS_CLOSED);
  assign bank_open = (cmd_bank_state == BS_OPEN);
  assign mode_unknown = (mode_res == RES_UNKNOWN);
  assign alloc_is_live = !bank_closed && !mode_unknown && !col_overlap;
  assign alloc_life = alloc_is_live ? LIFE_LIVE : LIFE_ABANDONED;

  always @* begin
    alloc_reason = REASON_NONE;
    if (bank_closed) begin
      alloc_reason = REASON_CLOSED_BANK;
    end else if (mode_unknown) begin
      alloc_reason = REASON_UNFRAMED;
    end else if (col_overlap) begin
      alloc_reason = REASON_DATA_CONFLICT;
    end
  end

  // The row is known only from an OPEN bank: an UNKNOWN bank never passes
  // its stale row on as a known one.
  assign alloc_row = bank_open ? cmd_bank_row : {ROW_W{1'b0}};
  assign alloc_row_res = bank_open ? RES_KNOWN : RES_UNKNOWN;
  assign alloc_bl = mode_unknown ? BL_NONE : mode_bl;

  // Latency and data cycles of this cycle's column command, for the framer.
  // The mode state presents a legal burst code whenever the mode is not
  // UNKNOWN (proved), and with the mode UNKNOWN nothing is framed.
  assign col_lat = cmd_is_write ? mode_wl : mode_rl;
  assign col_cycles = DCYC_ONE << (mode_bl - BL_MIN);

  // Error events are raised whatever the slot outcome.
  assign overflow_evt = cmd_is_col && !any_free;
  assign conflict_evt = cmd_is_col && !bank_closed && !mode_unknown && col_overlap;

  assign alloc_live = alloc_onehot & {PEND_DEPTH{alloc_is_live}};
  assign any_live_after_strobes = |slot_live_after_strobes;
  assign any_live_next = (|slot_stays_live) || (|alloc_live);
  assign incomplete_evt = |slot_incomplete;
  assign any_release = |slot_release;

  genvar slot;
  generate
    for (slot = 0; slot < PEND_DEPTH; slot = slot + 1) begin : g_slot
      // Slots below this one, for a parallel lowest-free select.
      localparam [PEND_DEPTH-1:0] LOWER_MASK = (1 << slot) - 1;

      // Control state: reset.
      reg  [    LIFE_W-1:0] life_reg;
      reg  [  REASON_W-1:0] reason_reg;
      // Bit j: slot j holds an earlier column command than this slot.
      reg  [PEND_DEPTH-1:0] older_reg;
      reg  [    LIFE_W-1:0] life_next;
      reg  [  REASON_W-1:0] reason_next;
      wire [PEND_DEPTH-1:0] older_next;
      reg                   end_ts_we;

      // Snapshot data: written at allocation, before the framer or the report
      // may read it (both look only at slots not FREE), so it needs no reset.
      // The end stamp is written whenever the slot finishes.
      reg                   dir_reg;
      reg  [      BA_W-1:0] bank_reg;
      reg  [     ROW_W-1:0] row_reg;
      reg  [     RES_W-1:0] row_res_reg;
      reg  [     COL_W-1:0] col_reg;
      reg  [      BL_W-1:0] bl_reg;
      reg  [     RES_W-1:0] burst_res_reg;
      reg  [      TS_W-1:0] issue_ts_reg;
      reg  [      TS_W-1:0] end_ts_reg;

      wire                  is_live;
      wire                  hit_abandon;

      assign is_live = (life_reg == LIFE_LIVE);
      assign hit_abandon = is_live && abandon_banks[bank_reg];
      assign slot_free[slot] = (life_reg == LIFE_FREE);
      assign slot_occupied[slot] = !slot_free[slot];
      assign alloc_onehot[slot] = alloc_any && slot_free[slot] && !(|(slot_free & LOWER_MASK));
      assign slot_live_after_strobes[slot] = is_live && !dev_reset && !slot_complete[slot] &&
          !slot_incomplete[slot];
      assign slot_stays_live[slot] = slot_live_after_strobes[slot] && !hit_abandon;

      // Per-slot effects, first match wins; monitor reset is in the flop.
      always @* begin
        life_next   = life_reg;
        reason_next = reason_reg;
        end_ts_we   = 1'b0;
        if (slot_release[slot]) begin
          life_next = LIFE_FREE;
        end else if (dev_reset && is_live) begin
          life_next   = LIFE_ABANDONED;
          reason_next = REASON_DEVICE_RESET;
          end_ts_we   = 1'b1;
        end else if (slot_complete[slot]) begin
          life_next   = LIFE_DONE;
          reason_next = REASON_NONE;
          end_ts_we   = 1'b1;
        end else if (slot_incomplete[slot]) begin
          life_next   = LIFE_ABANDONED;
          reason_next = REASON_DATA_INCOMPLETE;
          end_ts_we   = 1'b1;
        end else if (hit_abandon) begin
          life_next   = LIFE_ABANDONED;
          reason_next = abandon_reason;
          end_ts_we   = 1'b1;
        end else if (alloc_onehot[slot]) begin
          life_next   = alloc_life;
          reason_next = alloc_reason;
          // Published at once: it finishes in the cycle it is issued.
          end_ts_we   = !alloc_is_live;
        end
      end

      // Every slot occupied at allocation is older than the new one, and the
      // new one is older than no other.
      assign older_next = alloc_onehot[slot] ? slot_occupied : (older_reg & ~alloc_onehot);

      always @(posedge clk) begin
        if (!rst_n) begin
          life_reg   <= LIFE_FREE;
          reason_reg <= REASON_NONE;
          older_reg  <= {PEND_DEPTH{1'b0}};
        end else begin
          life_reg   <= life_next;
          reason_reg <= reason_next;
          older_reg  <= older_next;
        end
      end

      always @(posedge clk) begin
        if (alloc_onehot[slot]) begin
          dir_reg       <= cmd_is_write;
          bank_reg      <= cmd_bank;
          row_reg       <= alloc_row;
          row_res_reg   <= alloc_row_res;
          col_reg       <= cmd_col;
          bl_reg        <= alloc_bl;
          burst_res_reg <= mode_res;
          issue_ts_reg  <= ts_now;
        end
        if (end_ts_we) begin
          end_ts_reg <= ts_now;
        end
      end

      assign slot_life_flat[slot*LIFE_W+:LIFE_W] = life_reg;
      assign slot_reason_flat[slot*REASON_W+:REASON_W] = reason_reg;
      assign slot_dir[slot] = dir_reg;
      assign slot_bank_flat[slot*BA_W+:BA_W] = bank_reg;
      assign slot_row_flat[slot*ROW_W+:ROW_W] = row_reg;
      assign slot_row_res_flat[slot*RES_W+:RES_W] = row_res_reg;
      assign slot_col_flat[slot*COL_W+:COL_W] = col_reg;
      assign slot_bl_flat[slot*BL_W+:BL_W] = bl_reg;
      assign slot_burst_res_flat[slot*RES_W+:RES_W] = burst_res_reg;
      assign slot_issue_ts_flat[slot*TS_W+:TS_W] = issue_ts_reg;
      assign slot_end_ts_flat[slot*TS_W+:TS_W] = end_ts_reg;
      assign slot_older_flat[slot*PEND_DEPTH+:PEND_DEPTH] = older_reg;
      assign slot_live[slot] = is_live;
      assign incomplete_bank_terms[slot*BA_W+:BA_W] = slot_incomplete[slot] ? bank_reg : {BA_W{1'b0}};
    end
  endgenerate

  // The missed beat is one-hot, so an OR over the slots selects its bank.
  always @* begin
    incomplete_bank_or = {BA_W{1'b0}};
    for (bank_slot = 0; bank_slot < PEND_DEPTH; bank_slot = bank_slot + 1) begin
      incomplete_bank_or = incomplete_bank_or | incomplete_bank_terms[bank_slot*BA_W+:BA_W];
    end
  end
  assign incomplete_bank = incomplete_bank_or;

  // Kept equal to the number of slots not FREE: at most one allocation and
  // one release per cycle, and a slot is never both.
  always @* begin
    occupancy_next = occupancy_reg;
    if (alloc_any && !any_release) begin
      occupancy_next = occupancy_reg + OCC_ONE;
    end else if (!alloc_any && any_release) begin
      occupancy_next = occupancy_reg - OCC_ONE;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      occupancy_reg <= {OCC_W{1'b0}};
    end else begin
      occupancy_reg <= occupancy_next;
    end
  end

  assign occupancy = occupancy_reg;

endmodule
