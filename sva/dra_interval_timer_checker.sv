// dra_interval_timer_checker: the timer restarts at 0 while untracked, in
// device reset and at an apply; otherwise it counts down and reloads the
// interval figure, so ticks come exactly one effective interval apart.
module dra_interval_timer_checker #(
    parameter int INTERVAL_W = 16
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  tracking,
    input logic                  dev_reset,
    input logic                  cfg_apply,
    input logic [INTERVAL_W-1:0] cur_interval_m1,
    input logic                  tick,
    input logic [INTERVAL_W-1:0] timer_reg
);

  logic                  past_rst_n;
  logic                  past_restart;
  logic                  past_zero;
  logic [INTERVAL_W-1:0] past_timer;
  logic [INTERVAL_W-1:0] past_reload;

  always_ff @(posedge clk) begin
    past_rst_n   <= rst_n;
    past_restart <= dev_reset || cfg_apply || !tracking;
    past_zero    <= (timer_reg == '0);
    past_timer   <= timer_reg;
    past_reload  <= cur_interval_m1;
  end

  a_tick_definition :
  assert property (@(posedge clk) disable iff (!rst_n)
      tick == (tracking && !dev_reset && (timer_reg == '0)))
  else $error("dra_interval_timer: tick %b with timer %0d", tick, timer_reg);

  a_restart_to_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_rst_n && past_restart |-> timer_reg == '0)
  else $error("dra_interval_timer: timer %0d after a restart", timer_reg);

  a_reload_after_tick :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_rst_n && !past_restart && past_zero |-> timer_reg == past_reload)
  else $error("dra_interval_timer: timer %0d after a tick, reload %0d", timer_reg, past_reload);

  a_count_down :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_rst_n && !past_restart && !past_zero |-> timer_reg == past_timer - 1'b1)
  else $error("dra_interval_timer: timer %0d after %0d", timer_reg, past_timer);

  // The figure is constant between applies, so the timer never exceeds it.
  a_timer_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) tracking |-> timer_reg <= cur_interval_m1)
  else $error("dra_interval_timer: timer %0d above the reload %0d", timer_reg, cur_interval_m1);

  a_zero_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n) !past_rst_n |-> timer_reg == '0)
  else $error("dra_interval_timer: timer %0d after reset", timer_reg);

  // Meaningful in a four-state simulator or on a netlist.
  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) past_rst_n |-> !$isunknown(
      {tick, timer_reg}
  ))
  else $error("dra_interval_timer: unknown tick or timer after reset");

  c_tick :
  cover property (@(posedge clk) disable iff (!rst_n) tick);
  c_tick_every_cycle :
  cover property (@(posedge clk) disable iff (!rst_n) tick && (cur_interval_m1 == '0));
  c_tick_after_reload :
  cover property (@(posedge clk) disable iff (!rst_n)
      tick && past_rst_n && !past_restart && (past_timer == 1));

endmodule

bind dra_interval_timer dra_interval_timer_checker #(
    .INTERVAL_W(INTERVAL_W)
) u_dra_interval_timer_checker (.*);
