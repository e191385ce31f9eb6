// dfs_stream_tracker_checker: bound assertions on one stream's tracker. The
// position becomes known only at an anchor, a frame is counted only at a wrap,
// the frame count saturates, events need a claim, and the error flag is sticky.
module dfs_stream_tracker_checker #(
    parameter ADDR_W = 30,
    parameter CNT_W  = 16
) (
    input logic              clk,
    input logic              rst_n,
    input logic              restart,
    input logic              clear_sticky,
    input logic              claim,
    input logic              drop,
    input logic [ADDR_W-1:0] match_addr,
    input logic              match_outcome,
    input logic              match_burst_ok,
    input logic [ADDR_W-1:0] match_next,
    input logic              match_wrap,
    input logic              match_at_base,
    input logic              known,
    input logic [ADDR_W-1:0] expect_addr,
    input logic [ CNT_W-1:0] frames,
    input logic              err_flag,
    input logic [ADDR_W-1:0] err_addr,
    input logic              jump_evt,
    input logic              short_evt,
    input logic              lost_evt,
    input logic              burst_evt
);

  `include "dfs_defs.vh"

  localparam [CNT_W-1:0] CNT_MAX = {CNT_W{1'b1}};

  wire               complete = (match_outcome == OUTCOME_COMPLETE);
  wire               in_order = known && (match_addr == expect_addr);
  wire               advance = claim && (complete || in_order);
  wire               any_evt = jump_evt || short_evt || lost_evt || burst_evt;

  logic              past_rst_n;
  logic              past_restart;
  logic              past_clear;
  logic              past_claim;
  logic              past_drop;
  logic              past_complete;
  logic              past_advance;
  logic              past_wrap;
  logic [ADDR_W-1:0] past_next;
  logic [ADDR_W-1:0] past_addr;
  logic              past_known;
  logic [ADDR_W-1:0] past_expect;
  logic [ CNT_W-1:0] past_frames;
  logic              past_err_flag;
  logic [ADDR_W-1:0] past_err_addr;
  logic              past_any_evt;

  always_ff @(posedge clk) begin
    past_rst_n    <= rst_n;
    past_restart  <= restart;
    past_clear    <= clear_sticky;
    past_claim    <= claim;
    past_drop     <= drop;
    past_complete <= complete;
    past_advance  <= advance;
    past_wrap     <= match_wrap;
    past_next     <= match_next;
    past_addr     <= match_addr;
    past_known    <= known;
    past_expect   <= expect_addr;
    past_frames   <= frames;
    past_err_flag <= err_flag;
    past_err_addr <= err_addr;
    past_any_evt  <= any_evt;
  end

  wire run = past_rst_n && !past_restart;

  a_known_only_after_anchor :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_rst_n && !past_known && known |-> !past_restart && past_claim && past_complete)
  else $error("dfs_stream_tracker: position became known without an anchoring transfer");

  a_unknown_expect_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !known |-> expect_addr == '0)
  else $error("dfs_stream_tracker: expected address %h while the position is unknown", expect_addr);

  a_restart_clears :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_rst_n && past_restart |-> !known && (frames == '0))
  else $error("dfs_stream_tracker: position or frame count survived a restart");

  a_position_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
      run && past_advance |-> known && (expect_addr == past_next))
  else $error("dfs_stream_tracker: expected %h after a transfer giving %h", expect_addr, past_next);

  a_position_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      run && !past_advance && !past_drop |-> (known == past_known) && (expect_addr == past_expect))
  else $error("dfs_stream_tracker: position moved without a transfer");

  a_drop_forgets :
  assert property (@(posedge clk) disable iff (!rst_n) run && past_drop |-> !known)
  else $error("dfs_stream_tracker: position kept after an unplaced transfer of its direction");

  a_frame_only_at_wrap :
  assert property (@(posedge clk) disable iff (!rst_n)
      run && (frames != past_frames) |-> past_advance && past_wrap && (frames == past_frames + 1'b1))
  else $error("dfs_stream_tracker: frame count %0d -> %0d without a wrap", past_frames, frames);

  a_frame_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      run && past_advance && past_wrap && (past_frames != CNT_MAX) |-> frames == past_frames + 1'b1)
  else $error("dfs_stream_tracker: a wrap was not counted");

  a_frames_saturate :
  assert property (@(posedge clk) disable iff (!rst_n)
      run && (past_frames == CNT_MAX) |-> frames == CNT_MAX)
  else $error("dfs_stream_tracker: frame count wrapped");

  a_events_need_claim :
  assert property (@(posedge clk) disable iff (!rst_n) any_evt |-> claim)
  else $error("dfs_stream_tracker: an error event without a claim");

  a_one_position_verdict :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({jump_evt, short_evt, lost_evt}))
  else $error("dfs_stream_tracker: several position verdicts on one transfer");

  a_lost_is_abandoned :
  assert property (@(posedge clk) disable iff (!rst_n)
      claim |-> (lost_evt == !complete) && !(lost_evt && burst_evt))
  else $error("dfs_stream_tracker: LOST on a complete transfer, or BURST on an abandoned one");

  a_verdict :
  assert property (@(posedge clk) disable iff (!rst_n)
      (jump_evt == (claim && complete && known && !in_order && !match_at_base))
      && (short_evt == (claim && complete && known && !in_order && match_at_base))
      && (burst_evt == (claim && complete && !match_burst_ok)))
  else $error("dfs_stream_tracker: verdict disagrees with the position and the transfer");

  a_anchor_is_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !known |-> !jump_evt && !short_evt)
  else $error("dfs_stream_tracker: a position verdict before the anchor");

  a_err_flag_set :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_rst_n && past_any_evt |-> err_flag && (err_addr == past_addr))
  else $error("dfs_stream_tracker: error flag or address not taken from the last error");

  a_err_flag_sticky :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_rst_n && !past_any_evt && !past_clear |-> (err_flag == past_err_flag))
  else $error("dfs_stream_tracker: error flag changed without an error or a clear");

  a_err_cleared :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_rst_n && !past_any_evt && past_clear |-> !err_flag)
  else $error("dfs_stream_tracker: error flag survived a clear");

  a_err_addr_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_rst_n && !past_any_evt |-> err_addr == past_err_addr)
  else $error("dfs_stream_tracker: error address changed without an error");

  c_anchor :
  cover property (@(posedge clk) disable iff (!rst_n) claim && complete && !known);
  c_jump :
  cover property (@(posedge clk) disable iff (!rst_n) jump_evt);
  c_short :
  cover property (@(posedge clk) disable iff (!rst_n) short_evt);
  c_lost_in_order :
  cover property (@(posedge clk) disable iff (!rst_n) lost_evt && in_order);
  c_lost_elsewhere :
  cover property (@(posedge clk) disable iff (!rst_n) lost_evt && !in_order);
  c_jump_and_burst :
  cover property (@(posedge clk) disable iff (!rst_n) jump_evt && burst_evt);
  c_wrap :
  cover property (@(posedge clk) disable iff (!rst_n) advance && match_wrap);
  c_drop_known :
  cover property (@(posedge clk) disable iff (!rst_n) drop && known);
  c_frames_saturated :
  cover property (@(posedge clk) disable iff (!rst_n) frames == CNT_MAX);
  c_clear_with_error :
  cover property (@(posedge clk) disable iff (!rst_n) clear_sticky && any_evt);

  // Meaningful in a four-state simulator or on a netlist.
  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) past_rst_n |-> !$isunknown(
      {known, expect_addr, frames, err_flag, err_addr, jump_evt, short_evt, lost_evt, burst_evt}
  ))
  else $error("dfs_stream_tracker: unknown value on an output after reset");

endmodule

bind dfs_stream_tracker dfs_stream_tracker_checker #(
    .ADDR_W(ADDR_W),
    .CNT_W (CNT_W)
) u_dfs_stream_tracker_checker (.*);
