// dcm_sync_2ff: the project's synchronizer wrapper, two flops per bit. The only
// place synchronizer flops are instanced; a technology cell can replace it.
module dcm_sync_2ff #(
    parameter WIDTH = 1
) (
    input  wire             clk,
    input  wire [WIDTH-1:0] async_in,
    output wire [WIDTH-1:0] sync_out
);

  // No reset: the pair is a pipeline that refills itself within two edges, and
  // a reset on the first stage would add a path into a possibly metastable flop.
  reg [WIDTH-1:0] sync_meta_reg;
  reg [WIDTH-1:0] sync_out_reg;

  always @(posedge clk) begin
    sync_meta_reg <= async_in;
    sync_out_reg  <= sync_meta_reg;
  end

  assign sync_out = sync_out_reg;

endmodule
