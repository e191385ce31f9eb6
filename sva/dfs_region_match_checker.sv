// dfs_region_match_checker: bound assertions on the region match. A claim is
// made exactly by the active stream of the transfer's direction whose region
// held its address; its next address and wrap follow the step rebuilt from the
// tap and the configuration; unplaced events and drops are exact; the
// unframed flag is carried with the transfer.
module dfs_region_match_checker #(
    parameter STREAMS = 4,
    parameter ADDR_W  = 30,
    parameter TS_W    = 16
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          tap_valid,
    input logic                          tap_outcome,
    input logic                          tap_unframed,
    input logic                          tap_dir,
    input logic [            ADDR_W-1:0] tap_addr,
    input logic                          tap_placed,
    input logic                          tap_burst_known,
    input logic [                   2:0] tap_burst_len,
    input logic [              TS_W-1:0] tap_issue_ts,
    input logic [              TS_W-1:0] tap_end_ts,
    input logic [           STREAMS-1:0] stream_enable,
    input logic [           STREAMS-1:0] stream_dir,
    input logic [    STREAMS*ADDR_W-1:0] stream_base_flat,
    input logic [STREAMS*(ADDR_W+1)-1:0] stream_end_flat,
    input logic [         STREAMS*3-1:0] stream_burst_flat,
    input logic [           STREAMS-1:0] active,
    input logic                          applied,
    input logic                          match_valid,
    input logic [            ADDR_W-1:0] match_addr,
    input logic                          match_outcome,
    input logic                          match_unframed,
    input logic                          match_burst_ok,
    input logic [              TS_W-1:0] match_issue_ts,
    input logic [              TS_W-1:0] match_end_ts,
    input logic [           STREAMS-1:0] claim,
    input logic [            ADDR_W-1:0] match_next,
    input logic                          match_wrap,
    input logic                          match_at_base,
    input logic                          unplaced_evt,
    input logic [           STREAMS-1:0] unplaced_drop
);

  `include "dfs_defs.vh"

  localparam END_W = ADDR_W + 1;
  localparam BEATS_W = BL_MAX + 1;

  logic                      past_rst_n;
  logic                      past_tap_valid;
  logic                      past_tap_dir;
  logic                      past_tap_placed;
  logic [        ADDR_W-1:0] past_tap_addr;
  logic                      past_tap_outcome;
  logic                      past_tap_unframed;
  logic [       STREAMS-1:0] past_enable;
  logic [       STREAMS-1:0] past_dir;
  logic [STREAMS*ADDR_W-1:0] past_base;
  logic [ STREAMS*END_W-1:0] past_end;
  logic [     STREAMS*3-1:0] past_burst;
  logic                      past_tap_burst_known;
  logic [               2:0] past_tap_burst_len;
  logic [          TS_W-1:0] past_tap_issue_ts;
  logic [          TS_W-1:0] past_tap_end_ts;

  always_ff @(posedge clk) begin
    past_rst_n           <= rst_n;
    past_tap_valid       <= tap_valid;
    past_tap_dir         <= tap_dir;
    past_tap_placed      <= tap_placed;
    past_tap_addr        <= tap_addr;
    past_tap_outcome     <= tap_outcome;
    past_tap_unframed    <= tap_unframed;
    past_enable          <= stream_enable;
    past_dir             <= stream_dir;
    past_base            <= stream_base_flat;
    past_end             <= stream_end_flat;
    past_burst           <= stream_burst_flat;
    past_tap_burst_known <= tap_burst_known;
    past_tap_burst_len   <= tap_burst_len;
    past_tap_issue_ts    <= tap_issue_ts;
    past_tap_end_ts      <= tap_end_ts;
  end

  // Per stream, from the configuration the S1 compare used (one cycle back):
  // the transfer was in the region, and the next address stays in it.
  logic [STREAMS-1:0] was_in_region;
  logic [STREAMS-1:0] next_in_region;
  logic [STREAMS-1:0] base_right;
  logic [STREAMS-1:0] burst_right;
  logic [STREAMS-1:0] cand_expect;
  logic [STREAMS-1:0] wrap_right;
  logic [STREAMS-1:0] next_right;

  // Beats of a code by the specification's encoding: 2, 4, 8, 16 for 1 to 4.
  function automatic logic [BEATS_W-1:0] beats(input logic [2:0] code);
    case (code)
      3'd1: return BEATS_W'(2);
      3'd2: return BEATS_W'(4);
      3'd3: return BEATS_W'(8);
      3'd4: return BEATS_W'(16);
      default: return '0;
    endcase
  endfunction
  genvar stream;
  generate
    for (stream = 0; stream < STREAMS; stream = stream + 1) begin : g_stream
      assign was_in_region[stream] = past_enable[stream] && (past_dir[stream] == past_tap_dir)
          && past_tap_placed && (past_tap_addr >= past_base[stream*ADDR_W+:ADDR_W])
          && ({1'b0, past_tap_addr} < past_end[stream*END_W+:END_W]);
      assign next_in_region[stream] = (match_next >= past_base[stream*ADDR_W+:ADDR_W])
          && ({1'b0, match_next} < past_end[stream*END_W+:END_W]);
      assign base_right[stream] = match_at_base == (match_addr == past_base[stream*ADDR_W+:ADDR_W]);
      assign burst_right[stream] = match_burst_ok
          == (past_tap_burst_known && (past_tap_burst_len == past_burst[stream*3+:3]));
      assign cand_expect[stream] = past_enable[stream] && (past_dir[stream] == past_tap_dir);
      // Step, next and wrap of this stream, from the tapped length if known,
      // else the stream's own, against the region the S1 compare used.
      wire [BEATS_W-1:0] step_expect = past_tap_burst_known ? beats(
          past_tap_burst_len
      ) : beats(
          past_burst[stream*3+:3]
      );
      wire [END_W-1:0] next_expect = {1'b0, past_tap_addr} + END_W'(step_expect);
      wire wrap_expect = (next_expect >= past_end[stream*END_W+:END_W]);
      assign wrap_right[stream] = (match_wrap == wrap_expect);
      assign next_right[stream] = match_next
          == (wrap_expect ? past_base[stream*ADDR_W+:ADDR_W] : next_expect[ADDR_W-1:0]);
    end
  endgenerate

  a_one_claim :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(claim))
  else $error("dfs_region_match: several streams claim one transfer: %b", claim);

  a_claim_is_active :
  assert property (@(posedge clk) disable iff (!rst_n) (claim & ~active) == '0)
  else $error("dfs_region_match: claim %b by a stream not active %b", claim, active);

  a_claim_needs_transfer :
  assert property (@(posedge clk) disable iff (!rst_n) (claim != '0) |-> match_valid)
  else $error("dfs_region_match: claim without a transfer");

  a_claim_in_region :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_rst_n |-> (claim & ~was_in_region) == '0)
  else $error("dfs_region_match: claim %b outside the region or direction", claim);

  a_claimed_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_rst_n && match_valid |-> (match_addr == past_tap_addr)
          && (match_outcome == past_tap_outcome) && (match_issue_ts == past_tap_issue_ts)
          && (match_end_ts == past_tap_end_ts))
  else $error("dfs_region_match: M registers differ from the tap");

  // The unframed flag is an M register of the transfer like its outcome: the
  // tracker judges it in S2, so it must come from the same transfer.
  a_unframed_registered :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_rst_n && match_valid |-> match_unframed == past_tap_unframed)
  else
    $error(
        "dfs_region_match: match_unframed %b after tap_unframed %b",
        match_unframed,
        past_tap_unframed
    );

  a_transfer_follows :
  assert property (@(posedge clk) disable iff (!rst_n) past_rst_n |-> match_valid == past_tap_valid)
  else $error("dfs_region_match: match_valid %b after tap_valid %b", match_valid, past_tap_valid);

  a_next_in_region :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_rst_n |-> (claim & ~next_in_region) == '0)
  else $error("dfs_region_match: next address %h leaves the claiming region", match_next);

  a_at_base :
  assert property (@(posedge clk) disable iff (!rst_n) past_rst_n |-> (claim & ~base_right) == '0)
  else $error("dfs_region_match: at-base flag wrong for the claiming stream");

  a_burst_verdict :
  assert property (@(posedge clk) disable iff (!rst_n) past_rst_n |-> (claim & ~burst_right) == '0)
  else $error("dfs_region_match: burst verdict wrong for the claiming stream");

  // A claim exactly where the specification puts one: a transfer, placed, of
  // the stream's direction, inside its region in S1, the stream active in S2.
  a_claim_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_rst_n |-> claim == ({STREAMS{past_tap_valid}} & was_in_region & active))
  else
    $error(
        "dfs_region_match: claim %b, expected %b",
        claim,
        {STREAMS{past_tap_valid}} & was_in_region & active
    );

  a_wrap_and_next :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_rst_n |-> (claim & ~(wrap_right & next_right)) == '0)
  else
    $error(
        "dfs_region_match: next %h wrap %b wrong for the claiming stream", match_next, match_wrap
    );

  a_unplaced_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_rst_n |-> (unplaced_evt == (past_tap_valid && !past_tap_placed && applied))
          && (unplaced_drop == ({STREAMS{unplaced_evt}} & cand_expect & active)))
  else
    $error(
        "dfs_region_match: unplaced %b drop %b against the transfer", unplaced_evt, unplaced_drop
    );

  a_unplaced_not_claimed :
  assert property (@(posedge clk) disable iff (!rst_n) unplaced_evt |-> (claim == '0))
  else $error("dfs_region_match: an unplaced transfer was claimed");

  a_unplaced_needs_apply :
  assert property (@(posedge clk) disable iff (!rst_n) unplaced_evt |-> applied && match_valid)
  else $error("dfs_region_match: unplaced event without a transfer or before an apply");

  a_drop_is_active :
  assert property (@(posedge clk) disable iff (!rst_n)
      (unplaced_drop & ~active) == '0 && (unplaced_drop == '0 || unplaced_evt))
  else
    $error(
        "dfs_region_match: drop %b outside an unplaced event or active %b", unplaced_drop, active
    );

  c_claim :
  cover property (@(posedge clk) disable iff (!rst_n) claim != '0);
  c_wrap :
  cover property (@(posedge clk) disable iff (!rst_n) (claim != '0) && match_wrap);
  c_unplaced_drop :
  cover property (@(posedge clk) disable iff (!rst_n) unplaced_drop != '0);
  c_unframed_claim :
  cover property (@(posedge clk) disable iff (!rst_n) (claim != '0) && match_unframed);
  c_unframed_wrap :
  cover property (@(posedge clk) disable iff (!rst_n)
      (claim != '0) && match_unframed && match_wrap);
  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) (claim != '0) ##1 (claim != '0));

  // Meaningful in a four-state simulator or on a netlist.
  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) past_rst_n |-> !$isunknown(
      {
        match_valid,
        match_addr,
        match_outcome,
        match_unframed,
        match_burst_ok,
        claim,
        match_next,
        match_wrap,
        match_at_base,
        unplaced_evt,
        unplaced_drop
      }
  ))
  else $error("dfs_region_match: unknown value on a control output after reset");

endmodule

bind dfs_region_match dfs_region_match_checker #(
    .STREAMS(STREAMS),
    .ADDR_W (ADDR_W),
    .TS_W   (TS_W)
) u_dfs_region_match_checker (.*);
