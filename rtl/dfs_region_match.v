// dfs_region_match: S1 compares the transfer's linear address against every
// enabled region of its direction in parallel and registers the match with the
// matched stream's base, end and step (M registers); in S2 it forms the claim,
// the next expected address, the wrap and the unplaced event from them.
module dfs_region_match #(
    parameter STREAMS = 4,
    parameter ADDR_W  = 30,
    parameter TS_W    = 16
) (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire                          tap_valid,
    input  wire                          tap_outcome,
    input  wire                          tap_unframed,
    input  wire                          tap_dir,
    input  wire [            ADDR_W-1:0] tap_addr,
    input  wire                          tap_placed,
    input  wire                          tap_burst_known,
    input  wire [                   2:0] tap_burst_len,
    input  wire [              TS_W-1:0] tap_issue_ts,
    input  wire [              TS_W-1:0] tap_end_ts,
    input  wire [           STREAMS-1:0] stream_enable,
    input  wire [           STREAMS-1:0] stream_dir,
    input  wire [    STREAMS*ADDR_W-1:0] stream_base_flat,
    input  wire [STREAMS*(ADDR_W+1)-1:0] stream_end_flat,
    input  wire [         STREAMS*3-1:0] stream_burst_flat,
    input  wire [           STREAMS-1:0] active,
    input  wire                          applied,
    output wire                          match_valid,
    output wire [            ADDR_W-1:0] match_addr,
    output wire                          match_outcome,
    output wire                          match_unframed,
    output wire                          match_burst_ok,
    output wire [              TS_W-1:0] match_issue_ts,
    output wire [              TS_W-1:0] match_end_ts,
    output wire [           STREAMS-1:0] claim,
    output wire [            ADDR_W-1:0] match_next,
    output wire                          match_wrap,
    output wire                          match_at_base,
    output wire                          unplaced_evt,
    output wire [           STREAMS-1:0] unplaced_drop
);

  `include "dfs_defs.vh"

  localparam END_W = ADDR_W + 1;
  localparam [STEP_W-1:0] STEP_ZERO = {STEP_W{1'b0}};
  localparam [STEP_W-1:0] STEP_ONE = {{(STEP_W - 1) {1'b0}}, 1'b1};

  // S1, combinational on the T registers and the configuration in force.
  wire [STREAMS-1:0] cand;
  wire [STREAMS-1:0] hit;
  reg  [ ADDR_W-1:0] hit_base;
  reg  [  END_W-1:0] hit_end;
  reg  [   BL_W-1:0] hit_code;
  wire [ STEP_W-1:0] step;
  wire               burst_ok;

  // M registers.
  reg                valid_reg;
  reg  [STREAMS-1:0] hit_reg;
  reg  [STREAMS-1:0] cand_reg;
  reg                placed_reg;
  reg  [ ADDR_W-1:0] addr_reg;
  reg                outcome_reg;
  reg                unframed_reg;
  reg                burst_ok_reg;
  reg  [ ADDR_W-1:0] base_reg;
  reg  [  END_W-1:0] end_reg;
  reg  [ STEP_W-1:0] step_reg;
  reg  [   TS_W-1:0] issue_ts_reg;
  reg  [   TS_W-1:0] end_ts_reg;

  // S2.
  wire [  END_W-1:0] next_addr;

  // Beats of a burst-length code, 2**code, and 0 for a code that is no length.
  function [STEP_W-1:0] beats_of;
    input [BL_W-1:0] code;
    begin
      if ((code >= BL_MIN) && (code <= BL_MAX)) begin
        beats_of = STEP_ONE << code;
      end else begin
        beats_of = STEP_ZERO;
      end
    end
  endfunction

  genvar stream;
  generate
    for (stream = 0; stream < STREAMS; stream = stream + 1) begin : g_compare
      assign cand[stream] = stream_enable[stream] && (stream_dir[stream] == tap_dir);
      assign hit[stream] = cand[stream] && tap_placed
          && (tap_addr >= stream_base_flat[stream*ADDR_W+:ADDR_W])
          && ({1'b0, tap_addr} < stream_end_flat[stream*END_W+:END_W]);
    end
  endgenerate

  // AND-OR selection: with a valid configuration at most one enabled region
  // holds the address; overlapping enabled regions are never active, so the
  // mixed value they would give is never claimed.
  integer index;
  always @* begin
    hit_base = {ADDR_W{1'b0}};
    hit_end  = {END_W{1'b0}};
    hit_code = {BL_W{1'b0}};
    for (index = 0; index < STREAMS; index = index + 1) begin
      hit_base = hit_base | ({ADDR_W{hit[index]}} & stream_base_flat[index*ADDR_W+:ADDR_W]);
      hit_end  = hit_end | ({END_W{hit[index]}} & stream_end_flat[index*END_W+:END_W]);
      hit_code = hit_code | ({BL_W{hit[index]}} & stream_burst_flat[index*BL_W+:BL_W]);
    end
  end

  // The transfer's own length, when known, is what the controller covered;
  // stepping by it keeps one wrong length from also reading as a jump.
  assign step = !(|hit) ? STEP_ZERO : tap_burst_known ? beats_of(
      tap_burst_len
  ) : beats_of(
      hit_code
  );
  assign burst_ok = tap_burst_known && (tap_burst_len == hit_code);

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg    <= 1'b0;
      hit_reg      <= {STREAMS{1'b0}};
      cand_reg     <= {STREAMS{1'b0}};
      placed_reg   <= 1'b0;
      addr_reg     <= {ADDR_W{1'b0}};
      outcome_reg  <= 1'b0;
      unframed_reg <= 1'b0;
      burst_ok_reg <= 1'b0;
      base_reg     <= {ADDR_W{1'b0}};
      end_reg      <= {END_W{1'b0}};
      step_reg     <= STEP_ZERO;
      issue_ts_reg <= {TS_W{1'b0}};
      end_ts_reg   <= {TS_W{1'b0}};
    end else begin
      valid_reg    <= tap_valid;
      hit_reg      <= hit;
      cand_reg     <= cand;
      placed_reg   <= tap_placed;
      addr_reg     <= tap_addr;
      outcome_reg  <= tap_outcome;
      unframed_reg <= tap_unframed;
      burst_ok_reg <= burst_ok;
      base_reg     <= hit_base;
      end_reg      <= hit_end;
      step_reg     <= step;
      issue_ts_reg <= tap_issue_ts;
      end_ts_reg   <= tap_end_ts;
    end
  end

  // S2: one adder and one compare for whichever stream claims; the position
  // compare against each stream's expected address is in its tracker.
  assign next_addr = {1'b0, addr_reg} + {{(END_W - STEP_W) {1'b0}}, step_reg};
  assign match_wrap = (next_addr >= end_reg);
  assign match_next = match_wrap ? base_reg : next_addr[ADDR_W-1:0];
  assign match_at_base = (addr_reg == base_reg);
  assign claim = {STREAMS{valid_reg}} & hit_reg & active;
  assign unplaced_evt = valid_reg && !placed_reg && applied;
  assign unplaced_drop = {STREAMS{unplaced_evt}} & cand_reg & active;

  assign match_valid = valid_reg;
  assign match_addr = addr_reg;
  assign match_outcome = outcome_reg;
  assign match_unframed = unframed_reg;
  assign match_burst_ok = burst_ok_reg;
  assign match_issue_ts = issue_ts_reg;
  assign match_end_ts = end_ts_reg;

endmodule
