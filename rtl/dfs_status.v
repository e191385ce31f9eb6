// dfs_status: per error class a pulse, a sticky flag and a saturating counter,
// the transfer and claim counters, and the first-error capture; clear_sticky
// clears them and takes in the same cycle's events afresh.
module dfs_status #(
    parameter STREAMS = 4,
    parameter ADDR_W  = 30,
    parameter TS_W    = 16,
    parameter CNT_W   = 16
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               clear_sticky,
    input  wire               config_evt,
    input  wire [        2:0] config_stream,
    input  wire [ ADDR_W-1:0] config_base,
    input  wire [STREAMS-1:0] claim,
    input  wire [STREAMS-1:0] jump_flat,
    input  wire [STREAMS-1:0] short_flat,
    input  wire [STREAMS-1:0] lost_flat,
    input  wire [STREAMS-1:0] burst_flat,
    input  wire               unplaced_evt,
    input  wire               match_valid,
    input  wire [ ADDR_W-1:0] match_addr,
    input  wire [   TS_W-1:0] match_issue_ts,
    input  wire [   TS_W-1:0] match_end_ts,
    output wire [        5:0] err_pulse,
    output wire [        5:0] err_sticky,
    output wire [  CNT_W-1:0] config_count,
    output wire [  CNT_W-1:0] jump_count,
    output wire [  CNT_W-1:0] short_frame_count,
    output wire [  CNT_W-1:0] lost_count,
    output wire [  CNT_W-1:0] burst_count,
    output wire [  CNT_W-1:0] unplaced_count,
    output wire [  CNT_W-1:0] txn_count,
    output wire [  CNT_W-1:0] claimed_count,
    output wire               first_err_valid,
    output wire [        2:0] first_err_class,
    output wire [        2:0] first_err_stream,
    output wire [ ADDR_W-1:0] first_err_addr,
    output wire [   TS_W-1:0] first_err_issue_ts,
    output wire [   TS_W-1:0] first_err_end_ts
);

  `include "dfs_defs.vh"

  // Counter slots: the error classes at their class code, then transfers and
  // claims.
  localparam CNT_TXN = ERR_CLASSES;
  localparam CNT_CLAIMED = ERR_CLASSES + 1;
  localparam COUNTERS = ERR_CLASSES + 2;

  localparam [CNT_W-1:0] CNT_ZERO = {CNT_W{1'b0}};
  localparam [CNT_W-1:0] CNT_ONE = {{(CNT_W - 1) {1'b0}}, 1'b1};
  localparam [CNT_W-1:0] CNT_MAX = {CNT_W{1'b1}};
  localparam [ERR_CLASS_W-1:0] CLASS_CONFIG = ERR_CONFIG;
  localparam [ERR_CLASS_W-1:0] CLASS_JUMP = ERR_JUMP;
  localparam [ERR_CLASS_W-1:0] CLASS_SHORT_FRAME = ERR_SHORT_FRAME;
  localparam [ERR_CLASS_W-1:0] CLASS_LOST = ERR_LOST;
  localparam [ERR_CLASS_W-1:0] CLASS_BURST = ERR_BURST;

  wire [   ERR_CLASSES-1:0] err_raised;
  wire [      COUNTERS-1:0] count_event;
  wire                      first_err_take;
  reg  [  STREAM_IDX_W-1:0] claim_stream;
  reg  [   ERR_CLASS_W-1:0] lowest_class;
  reg  [  STREAM_IDX_W-1:0] lowest_stream;
  reg  [        ADDR_W-1:0] lowest_addr;
  reg  [          TS_W-1:0] lowest_issue_ts;
  reg  [          TS_W-1:0] lowest_end_ts;

  reg  [   ERR_CLASSES-1:0] err_pulse_reg;
  reg  [   ERR_CLASSES-1:0] err_sticky_reg;
  wire [   ERR_CLASSES-1:0] err_sticky_next;
  // Counter k at bits [k*CNT_W +: CNT_W].
  reg  [COUNTERS*CNT_W-1:0] count_reg;
  wire [COUNTERS*CNT_W-1:0] count_next;
  reg                       first_err_valid_reg;
  reg  [   ERR_CLASS_W-1:0] first_err_class_reg;
  reg  [  STREAM_IDX_W-1:0] first_err_stream_reg;
  reg  [        ADDR_W-1:0] first_err_addr_reg;
  reg  [          TS_W-1:0] first_err_issue_ts_reg;
  reg  [          TS_W-1:0] first_err_end_ts_reg;
  reg                       first_err_valid_next;
  reg  [   ERR_CLASS_W-1:0] first_err_class_next;
  reg  [  STREAM_IDX_W-1:0] first_err_stream_next;
  reg  [        ADDR_W-1:0] first_err_addr_next;
  reg  [          TS_W-1:0] first_err_issue_ts_next;
  reg  [          TS_W-1:0] first_err_end_ts_next;

  // At most one stream claims, so an OR over streams is the class event.
  assign err_raised[ERR_CONFIG] = config_evt;
  assign err_raised[ERR_JUMP] = |jump_flat;
  assign err_raised[ERR_SHORT_FRAME] = |short_flat;
  assign err_raised[ERR_LOST] = |lost_flat;
  assign err_raised[ERR_BURST] = |burst_flat;
  assign err_raised[ERR_UNPLACED] = unplaced_evt;

  assign count_event[ERR_CLASSES-1:0] = err_raised;
  assign count_event[CNT_TXN] = match_valid;
  assign count_event[CNT_CLAIMED] = |claim;

  integer index;
  always @* begin
    claim_stream = {STREAM_IDX_W{1'b0}};
    for (index = STREAMS - 1; index >= 0; index = index - 1) begin
      if (claim[index]) begin
        claim_stream = index[STREAM_IDX_W-1:0];
      end
    end
  end

  // Lowest class code wins; CONFIG names a stream and its base, the transfer
  // classes the claiming stream and the transfer. UNPLACED is never captured.
  always @* begin
    lowest_class    = CLASS_CONFIG;
    lowest_stream   = config_stream;
    lowest_addr     = config_base;
    lowest_issue_ts = {TS_W{1'b0}};
    lowest_end_ts   = {TS_W{1'b0}};
    if (!err_raised[ERR_CONFIG]) begin
      lowest_stream   = claim_stream;
      lowest_addr     = match_addr;
      lowest_issue_ts = match_issue_ts;
      lowest_end_ts   = match_end_ts;
      if (err_raised[ERR_JUMP]) begin
        lowest_class = CLASS_JUMP;
      end else if (err_raised[ERR_SHORT_FRAME]) begin
        lowest_class = CLASS_SHORT_FRAME;
      end else if (err_raised[ERR_LOST]) begin
        lowest_class = CLASS_LOST;
      end else begin
        lowest_class = CLASS_BURST;
      end
    end
  end

  assign first_err_take = (clear_sticky || !first_err_valid_reg) && (|err_raised[ERR_JUDGED-1:0]);

  // A clear takes in this cycle's events afresh, so nothing raised in the
  // clearing cycle is lost. Counters saturate instead of wrapping, so a large
  // count never reads as a small one.
  genvar counter;
  generate
    for (counter = 0; counter < COUNTERS; counter = counter + 1) begin : g_counter
      wire [CNT_W-1:0] count_cur = count_reg[counter*CNT_W+:CNT_W];
      assign count_next[counter*CNT_W+:CNT_W] = clear_sticky
          ? (count_event[counter] ? CNT_ONE : CNT_ZERO)
          : (count_event[counter] && (count_cur != CNT_MAX)) ? count_cur + CNT_ONE
          : count_cur;
    end
  endgenerate

  assign err_sticky_next = err_raised | (clear_sticky ? {ERR_CLASSES{1'b0}} : err_sticky_reg);

  always @* begin
    first_err_valid_next    = first_err_valid_reg;
    first_err_class_next    = first_err_class_reg;
    first_err_stream_next   = first_err_stream_reg;
    first_err_addr_next     = first_err_addr_reg;
    first_err_issue_ts_next = first_err_issue_ts_reg;
    first_err_end_ts_next   = first_err_end_ts_reg;
    if (first_err_take) begin
      first_err_valid_next    = 1'b1;
      first_err_class_next    = lowest_class;
      first_err_stream_next   = lowest_stream;
      first_err_addr_next     = lowest_addr;
      first_err_issue_ts_next = lowest_issue_ts;
      first_err_end_ts_next   = lowest_end_ts;
    end else if (clear_sticky) begin
      first_err_valid_next    = 1'b0;
      first_err_class_next    = {ERR_CLASS_W{1'b0}};
      first_err_stream_next   = {STREAM_IDX_W{1'b0}};
      first_err_addr_next     = {ADDR_W{1'b0}};
      first_err_issue_ts_next = {TS_W{1'b0}};
      first_err_end_ts_next   = {TS_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg              <= {(COUNTERS * CNT_W) {1'b0}};
      err_pulse_reg          <= {ERR_CLASSES{1'b0}};
      err_sticky_reg         <= {ERR_CLASSES{1'b0}};
      first_err_valid_reg    <= 1'b0;
      first_err_class_reg    <= {ERR_CLASS_W{1'b0}};
      first_err_stream_reg   <= {STREAM_IDX_W{1'b0}};
      first_err_addr_reg     <= {ADDR_W{1'b0}};
      first_err_issue_ts_reg <= {TS_W{1'b0}};
      first_err_end_ts_reg   <= {TS_W{1'b0}};
    end else begin
      count_reg              <= count_next;
      err_pulse_reg          <= err_raised;
      err_sticky_reg         <= err_sticky_next;
      first_err_valid_reg    <= first_err_valid_next;
      first_err_class_reg    <= first_err_class_next;
      first_err_stream_reg   <= first_err_stream_next;
      first_err_addr_reg     <= first_err_addr_next;
      first_err_issue_ts_reg <= first_err_issue_ts_next;
      first_err_end_ts_reg   <= first_err_end_ts_next;
    end
  end

  assign err_pulse          = err_pulse_reg;
  assign err_sticky         = err_sticky_reg;
  assign config_count       = count_reg[ERR_CONFIG*CNT_W+:CNT_W];
  assign jump_count         = count_reg[ERR_JUMP*CNT_W+:CNT_W];
  assign short_frame_count  = count_reg[ERR_SHORT_FRAME*CNT_W+:CNT_W];
  assign lost_count         = count_reg[ERR_LOST*CNT_W+:CNT_W];
  assign burst_count        = count_reg[ERR_BURST*CNT_W+:CNT_W];
  assign unplaced_count     = count_reg[ERR_UNPLACED*CNT_W+:CNT_W];
  assign txn_count          = count_reg[CNT_TXN*CNT_W+:CNT_W];
  assign claimed_count      = count_reg[CNT_CLAIMED*CNT_W+:CNT_W];
  assign first_err_valid    = first_err_valid_reg;
  assign first_err_class    = first_err_class_reg;
  assign first_err_stream   = first_err_stream_reg;
  assign first_err_addr     = first_err_addr_reg;
  assign first_err_issue_ts = first_err_issue_ts_reg;
  assign first_err_end_ts   = first_err_end_ts_reg;

endmodule
