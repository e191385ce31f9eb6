// dra_interval_timer: the auditor's own refresh-interval timer. Ticks once
// per effective interval while the debt is tracked and owed; held at 0 while it
// is not, during device reset, until the start of service and at an apply, so
// the next cycle ticks.
module dra_interval_timer #(
    parameter INTERVAL_W = 16
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  tracking,
    input  wire                  dev_reset,
    input  wire                  waiting,
    input  wire                  cfg_apply,
    input  wire [INTERVAL_W-1:0] cur_interval_m1,
    output wire                  tick
);

  localparam [INTERVAL_W-1:0] TIMER_ZERO = {INTERVAL_W{1'b0}};
  localparam [INTERVAL_W-1:0] TIMER_ONE = {{(INTERVAL_W - 1) {1'b0}}, 1'b1};

  reg  [INTERVAL_W-1:0] timer_reg;
  reg  [INTERVAL_W-1:0] timer_next;
  wire                  timer_zero;

  assign timer_zero = (timer_reg == TIMER_ZERO);

  // Restarting at 0 puts the first due refresh in the first cycle after the
  // start of service or an apply: the earliest the controller can owe it.
  always @* begin
    if (dev_reset || cfg_apply || !tracking || waiting) begin
      timer_next = TIMER_ZERO;
    end else if (timer_zero) begin
      timer_next = cur_interval_m1;
    end else begin
      timer_next = timer_reg - TIMER_ONE;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      timer_reg <= TIMER_ZERO;
    end else begin
      timer_reg <= timer_next;
    end
  end

  assign tick = tracking && !dev_reset && !waiting && timer_zero;

endmodule
