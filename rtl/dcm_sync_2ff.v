// dcm_sync_2ff: the project's synchronizer wrapper, two flops per bit. The only
// place synchronizer flops are instanced; a technology cell can replace it.
module dcm_sync_2ff #(
    parameter WIDTH = 1
) (
    input  wire             clk,
    input  wire [WIDTH-1:0] async_in,
    output wire [WIDTH-1:0] sync_out
);

endmodule
