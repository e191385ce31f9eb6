// dra_interval_timer_checker: ticks counted against the effective interval
// on the checker's own cycle count, without the unit's timer: the first
// eligible cycle after a restart ticks, then exactly one tick per interval.
module dra_interval_timer_checker #(
    parameter int INTERVAL_W = 16
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  tracking,
    input logic                  dev_reset,
    input logic                  waiting,
    input logic                  cfg_apply,
    input logic [INTERVAL_W-1:0] cur_interval_m1,
    input logic                  tick
);

  // The effective interval T in cycles, and whether a tick may happen at all.
  int   period;
  logic eligible;
  logic restart;
  always_comb begin
    period   = int'(cur_interval_m1) + 1;
    eligible = tracking && !dev_reset && !waiting;
    restart  = !tracking || dev_reset || waiting || cfg_apply;
  end

  // Cycles since the last tick with no restart between (0: none counted), and
  // whether the cycle before was a restart or a reset.
  int   since_tick;
  logic after_restart;
  int   window_ticks;
  int   window_cycles;
  logic after_wait;

  always_ff @(posedge clk) begin
    after_wait <= waiting;
    if (!rst_n || restart) begin
      since_tick    <= 0;
      after_restart <= 1'b1;
      window_ticks  <= 0;
      window_cycles <= 0;
    end else begin
      after_restart <= 1'b0;
      if (tick) begin
        since_tick <= 1;
      end else if (since_tick != 0) begin
        since_tick <= since_tick + 1;
      end
      // A window of whole intervals from the first tick after a restart.
      if (window_cycles == period) begin
        window_cycles <= 1;
        window_ticks  <= int'(tick);
      end else begin
        window_cycles <= window_cycles + 1;
        window_ticks  <= window_ticks + int'(tick);
      end
    end
  end

  wire due = after_restart || (since_tick == period);

  a_tick_only_when_eligible :
  assert property (@(posedge clk) disable iff (!rst_n) tick |-> eligible)
  else $error("dra_interval_timer: tick while not tracked, in device reset or waiting");

  a_first_tick_after_restart :
  assert property (@(posedge clk) disable iff (!rst_n) eligible && after_restart |-> tick)
  else $error("dra_interval_timer: no tick in the first cycle after a restart");

  a_tick_when_due :
  assert property (@(posedge clk) disable iff (!rst_n) eligible && due |-> tick)
  else
    $error(
        "dra_interval_timer: no tick %0d cycles after the last, interval %0d", since_tick, period
    );

  a_no_early_tick :
  assert property (@(posedge clk) disable iff (!rst_n) tick |-> due)
  else
    $error("dra_interval_timer: tick %0d cycles after the last, interval %0d", since_tick, period);

  // Counted over whole intervals: one tick per window of T cycles, never two.
  a_one_tick_per_window :
  assert property (@(posedge clk) disable iff (!rst_n) (window_cycles == period) |-> window_ticks == 1)
  else $error("dra_interval_timer: %0d ticks in an interval of %0d cycles", window_ticks, period);

  // Meaningful in a four-state simulator or on a netlist.
  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(tick))
  else $error("dra_interval_timer: unknown tick after reset");

  c_tick :
  cover property (@(posedge clk) disable iff (!rst_n) tick);
  c_tick_every_cycle :
  cover property (@(posedge clk) disable iff (!rst_n) tick && (period == 1));
  c_tick_after_full_interval :
  cover property (@(posedge clk) disable iff (!rst_n) tick && !after_restart && (period > 1));
  c_first_tick_after_wait :
  cover property (@(posedge clk) disable iff (!rst_n) tick && after_restart && after_wait);
  c_restart_mid_interval :
  cover property (@(posedge clk) disable iff (!rst_n)
      tracking && cfg_apply && (since_tick > 1) && (since_tick < period));

endmodule

bind dra_interval_timer dra_interval_timer_checker #(
    .INTERVAL_W(INTERVAL_W)
) u_dra_interval_timer_checker (.*);
