// dfs_stream_tracker: one stream's position (known, expected next address), its
// frame count, the verdict on each transfer it claims, and its sticky error
// flag with the address of its latest error.
module dfs_stream_tracker #(
    parameter ADDR_W = 30,
    parameter CNT_W  = 16
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              restart,
    input  wire              clear_sticky,
    input  wire              claim,
    input  wire              drop,
    input  wire [ADDR_W-1:0] match_addr,
    input  wire              match_outcome,
    input  wire              match_unframed,
    input  wire              match_burst_ok,
    input  wire [ADDR_W-1:0] match_next,
    input  wire              match_wrap,
    input  wire              match_at_base,
    output wire              known,
    output wire [ADDR_W-1:0] expect_addr,
    output wire [ CNT_W-1:0] frames,
    output wire              err_flag,
    output wire [ADDR_W-1:0] err_addr,
    output wire              jump_evt,
    output wire              short_evt,
    output wire              lost_evt,
    output wire              burst_evt
);

  `include "dfs_defs.vh"

  localparam [CNT_W-1:0] CNT_ONE = {{(CNT_W - 1) {1'b0}}, 1'b1};
  localparam [CNT_W-1:0] CNT_MAX = {CNT_W{1'b1}};

  reg               known_reg;
  reg  [ADDR_W-1:0] expect_reg;
  reg  [ CNT_W-1:0] frames_reg;
  reg               err_flag_reg;
  reg  [ADDR_W-1:0] err_addr_reg;
  reg               known_next;
  reg  [ADDR_W-1:0] expect_next;
  reg  [ CNT_W-1:0] frames_next;
  reg               err_flag_next;
  reg  [ADDR_W-1:0] err_addr_next;

  wire              complete;
  wire              in_order;
  wire              advance;
  wire              any_err;

  assign complete  = (match_outcome == OUTCOME_COMPLETE);
  assign in_order  = known_reg && (match_addr == expect_reg);
  // A complete transfer always moves the position (anchor or follow); an
  // abandoned one only where it filled the expected slot, so a hole costs one
  // LOST and the next burst is still in order. An unframed abandon moves the
  // position the same way but is no evidence of a hole, so it raises nothing.
  assign advance   = claim && (complete || in_order);

  assign jump_evt  = claim && complete && known_reg && !in_order && !match_at_base;
  assign short_evt = claim && complete && known_reg && !in_order && match_at_base;
  assign lost_evt  = claim && !complete && !match_unframed;
  assign burst_evt = claim && complete && !match_burst_ok;
  assign any_err   = jump_evt || short_evt || lost_evt || burst_evt;

  // Per edge, first that applies: restart, a transfer that moves the
  // position, an unplaced transfer of the stream's direction.
  always @* begin
    known_next  = known_reg;
    expect_next = expect_reg;
    frames_next = frames_reg;
    if (restart) begin
      known_next  = 1'b0;
      expect_next = {ADDR_W{1'b0}};
      frames_next = {CNT_W{1'b0}};
    end else if (advance) begin
      known_next  = 1'b1;
      expect_next = match_next;
      // Saturates so that a long run never reads as a short one.
      if (match_wrap && (frames_reg != CNT_MAX)) begin
        frames_next = frames_reg + CNT_ONE;
      end
    end else if (drop) begin
      known_next  = 1'b0;
      expect_next = {ADDR_W{1'b0}};
    end
  end

  // An error in the clearing cycle sets the flag again: a clear loses nothing.
  always @* begin
    err_flag_next = err_flag_reg;
    err_addr_next = err_addr_reg;
    if (any_err) begin
      err_flag_next = 1'b1;
      err_addr_next = match_addr;
    end else if (clear_sticky) begin
      err_flag_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      known_reg    <= 1'b0;
      expect_reg   <= {ADDR_W{1'b0}};
      frames_reg   <= {CNT_W{1'b0}};
      err_flag_reg <= 1'b0;
      err_addr_reg <= {ADDR_W{1'b0}};
    end else begin
      known_reg    <= known_next;
      expect_reg   <= expect_next;
      frames_reg   <= frames_next;
      err_flag_reg <= err_flag_next;
      err_addr_reg <= err_addr_next;
    end
  end

  assign known       = known_reg;
  assign expect_addr = expect_reg;
  assign frames      = frames_reg;
  assign err_flag    = err_flag_reg;
  assign err_addr    = err_addr_reg;

endmodule
