// dfs_stream_tracker_checker: bound assertions on one stream's tracker. A
// shadow position kept here by the specification's verdict table gives the
// expected position, frame count and verdict of every transfer; the frame count
// saturates, events need a claim, the error flag is sticky, and an unframed
// transfer moves the position as an abandoned one and raises nothing.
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
    input logic              match_unframed,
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

  localparam [CNT_W-1:0] CNT_ONE = {{(CNT_W - 1) {1'b0}}, 1'b1};
  localparam [CNT_W-1:0] CNT_MAX = {CNT_W{1'b1}};

  wire               any_evt = jump_evt || short_evt || lost_evt || burst_evt;
  // Unframed: an abandoned transfer with the reason UNFRAMED (the flag means
  // nothing on a complete one); an abandoned one of any other reason is a hole.
  wire               unframed = (match_outcome == OUTCOME_ABANDONED) && match_unframed;

  // Shadow position, kept from the unit's inputs by the specification's
  // verdict table and edge order (reset, restart, claim, drop); the verdict
  // is judged against it, never against the unit's own position.
  logic              model_known;
  logic [ADDR_W-1:0] model_expect;
  logic [ CNT_W-1:0] model_frames;
  logic              verdict_jump;
  logic              verdict_short;
  logic              verdict_lost;
  logic              verdict_burst;
  logic              verdict_moves;
  // Checker-only flag: the shadow is exact from the first reset edge on.
  /* verilator lint_off PROCASSINIT */
  logic              model_reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_comb begin
    verdict_jump  = 1'b0;
    verdict_short = 1'b0;
    verdict_lost  = 1'b0;
    verdict_burst = 1'b0;
    verdict_moves = 1'b0;
    if (claim) begin
      case (match_outcome)
        OUTCOME_COMPLETE: begin
          // Anchor, in order, SHORT_FRAME or JUMP: the position follows.
          verdict_moves = 1'b1;
          verdict_burst = !match_burst_ok;
          if (model_known && (match_addr != model_expect)) begin
            verdict_short = match_at_base;
            verdict_jump  = !match_at_base;
          end
        end
        default: begin
          // A hole fills the expected slot only where there is one; an
          // unframed transfer moves the same way but is no evidence of a
          // hole, so it raises no class.
          verdict_lost  = !unframed;
          verdict_moves = model_known && (match_addr == model_expect);
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_reset_seen <= 1'b1;
      model_known      <= 1'b0;
      model_expect     <= '0;
      model_frames     <= '0;
    end else if (restart) begin
      model_known  <= 1'b0;
      model_expect <= '0;
      model_frames <= '0;
    end else if (verdict_moves) begin
      model_known  <= 1'b1;
      model_expect <= match_next;
      if (match_wrap && (model_frames != CNT_MAX)) model_frames <= model_frames + CNT_ONE;
    end else if (drop) begin
      model_known  <= 1'b0;
      model_expect <= '0;
    end
  end

  logic              past_rst_n;
  logic              past_restart;
  logic              past_clear;
  logic              past_claim;
  logic              past_drop;
  logic              past_complete;
  logic [ADDR_W-1:0] past_addr;
  logic              past_unframed_claim;
  logic [ADDR_W-1:0] past_next;
  logic              past_wrap;
  logic [ADDR_W-1:0] past_expect;
  logic              past_known;
  logic [ CNT_W-1:0] past_frames;
  logic              past_err_flag;
  logic [ADDR_W-1:0] past_err_addr;
  logic              past_any_evt;

  always_ff @(posedge clk) begin
    past_rst_n          <= rst_n;
    past_restart        <= restart;
    past_clear          <= clear_sticky;
    past_claim          <= claim;
    past_drop           <= drop;
    past_complete       <= (match_outcome == OUTCOME_COMPLETE);
    past_addr           <= match_addr;
    past_unframed_claim <= claim && unframed;
    past_next           <= match_next;
    past_wrap           <= match_wrap;
    past_expect         <= expect_addr;
    past_known          <= known;
    past_frames         <= frames;
    past_err_flag       <= err_flag;
    past_err_addr       <= err_addr;
    past_any_evt        <= any_evt;
  end

  wire run = past_rst_n && !past_restart;
  // Against the unit's own position of the previous cycle, apart from the
  // shadow: did the claimed transfer sit at the expected address?
  wire past_in_order = past_known && (past_addr == past_expect);
  wire [CNT_W-1:0] frames_after_wrap = (past_frames == CNT_MAX) ? CNT_MAX : past_frames + CNT_ONE;

  a_position_is_model :
  assert property (@(posedge clk) disable iff (!rst_n) model_reset_seen
      |-> (known == model_known) && (expect_addr == model_expect) && (frames == model_frames))
  else
    $error(
        "dfs_stream_tracker: position %b %h frames %0d, shadow %b %h frames %0d",
        known,
        expect_addr,
        frames,
        model_known,
        model_expect,
        model_frames
    );

  a_verdict_table :
  assert property (@(posedge clk) disable iff (!rst_n) model_reset_seen
      |-> {jump_evt, short_evt, lost_evt, burst_evt}
          == {verdict_jump, verdict_short, verdict_lost, verdict_burst})
  else
    $error(
        "dfs_stream_tracker: verdict %b, the table gives %b",
        {
          jump_evt, short_evt, lost_evt, burst_evt
        },
        {
          verdict_jump, verdict_short, verdict_lost, verdict_burst
        }
    );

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

  a_drop_forgets :
  assert property (@(posedge clk) disable iff (!rst_n) run && past_drop |-> !known)
  else $error("dfs_stream_tracker: position kept after an unplaced transfer of its direction");

  a_frames_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      run |-> (frames == past_frames) || (frames == past_frames + CNT_ONE))
  else $error("dfs_stream_tracker: frame count %0d -> %0d", past_frames, frames);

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

  a_unframed_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) claim && unframed |-> !any_evt)
  else
    $error(
        "dfs_stream_tracker: unframed transfer raised jump %b short %b lost %b burst %b",
        jump_evt,
        short_evt,
        lost_evt,
        burst_evt
    );

  a_abandoned_is_lost :
  assert property (@(posedge clk) disable iff (!rst_n)
      claim && (match_outcome == OUTCOME_ABANDONED) && !match_unframed |-> lost_evt)
  else $error("dfs_stream_tracker: an abandoned transfer of another reason raised no LOST");

  a_unframed_advances :
  assert property (@(posedge clk) disable iff (!rst_n)
      run && past_unframed_claim && past_in_order |-> known && (expect_addr == past_next)
          && (frames == (past_wrap ? frames_after_wrap : past_frames)))
  else
    $error(
        "dfs_stream_tracker: unframed at the expected address: position %b %h frames %0d",
        known,
        expect_addr,
        frames
    );

  // A drop in the same cycle as a claim cannot occur (a claim needs a placed
  // transfer, a drop an unplaced one), so that case is left out.
  a_unframed_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      run && past_unframed_claim && !past_in_order && !past_drop |-> (known == past_known)
          && (expect_addr == past_expect) && (frames == past_frames))
  else
    $error(
        "dfs_stream_tracker: unframed elsewhere moved the position to %b %h frames %0d",
        known,
        expect_addr,
        frames
    );

  c_anchor :
  cover property (@(posedge clk) disable iff (!rst_n) verdict_moves && !model_known);
  c_jump :
  cover property (@(posedge clk) disable iff (!rst_n) jump_evt);
  c_short :
  cover property (@(posedge clk) disable iff (!rst_n) short_evt);
  c_lost_in_order :
  cover property (@(posedge clk) disable iff (!rst_n) lost_evt && verdict_moves);
  c_lost_elsewhere :
  cover property (@(posedge clk) disable iff (!rst_n) lost_evt && !verdict_moves);
  c_unframed_in_order :
  cover property (@(posedge clk) disable iff (!rst_n) claim && unframed && verdict_moves);
  c_unframed_elsewhere :
  cover property (@(posedge clk) disable iff (!rst_n)
      claim && unframed && model_known && !verdict_moves);
  c_unframed_unknown :
  cover property (@(posedge clk) disable iff (!rst_n) claim && unframed && !model_known);
  c_unframed_wrap :
  cover property (@(posedge clk) disable iff (!rst_n)
      claim && unframed && verdict_moves && match_wrap);
  c_jump_and_burst :
  cover property (@(posedge clk) disable iff (!rst_n) jump_evt && burst_evt);
  c_wrap :
  cover property (@(posedge clk) disable iff (!rst_n) verdict_moves && match_wrap);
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
