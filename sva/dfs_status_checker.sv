// dfs_status_checker: bound assertions on the status unit. Counters move by at
// most one, only up, and saturate; sticky flags hold until a clear, which loses
// no event; the first-error capture holds while valid; outputs are known.
module dfs_status_checker #(
    parameter STREAMS = 4,
    parameter ADDR_W  = 30,
    parameter TS_W    = 16,
    parameter CNT_W   = 16
) (
    input logic               clk,
    input logic               rst_n,
    input logic               clear_sticky,
    input logic               config_evt,
    input logic [        2:0] config_stream,
    input logic [ ADDR_W-1:0] config_base,
    input logic [STREAMS-1:0] claim,
    input logic [STREAMS-1:0] jump_flat,
    input logic [STREAMS-1:0] short_flat,
    input logic [STREAMS-1:0] lost_flat,
    input logic [STREAMS-1:0] burst_flat,
    input logic               unplaced_evt,
    input logic               match_valid,
    input logic [ ADDR_W-1:0] match_addr,
    input logic [   TS_W-1:0] match_issue_ts,
    input logic [   TS_W-1:0] match_end_ts,
    input logic [        5:0] err_pulse,
    input logic [        5:0] err_sticky,
    input logic [  CNT_W-1:0] config_count,
    input logic [  CNT_W-1:0] jump_count,
    input logic [  CNT_W-1:0] short_frame_count,
    input logic [  CNT_W-1:0] lost_count,
    input logic [  CNT_W-1:0] burst_count,
    input logic [  CNT_W-1:0] unplaced_count,
    input logic [  CNT_W-1:0] txn_count,
    input logic [  CNT_W-1:0] claimed_count,
    input logic               first_err_valid,
    input logic [        2:0] first_err_class,
    input logic [        2:0] first_err_stream,
    input logic [ ADDR_W-1:0] first_err_addr,
    input logic [   TS_W-1:0] first_err_issue_ts,
    input logic [   TS_W-1:0] first_err_end_ts
);

  `include "dfs_defs.vh"

  localparam COUNTERS = ERR_CLASSES + 2;
  localparam [CNT_W-1:0] CNT_MAX = {CNT_W{1'b1}};
  localparam CAPTURE_W = 3 + 3 + ADDR_W + 2 * TS_W;

  wire [ERR_CLASSES-1:0] class_raised = {
    unplaced_evt, |burst_flat, |lost_flat, |short_flat, |jump_flat, config_evt
  };
  wire [COUNTERS-1:0] counter_event = {|claim, match_valid, class_raised};
  wire [COUNTERS*CNT_W-1:0] counter_flat = {
    claimed_count,
    txn_count,
    unplaced_count,
    burst_count,
    lost_count,
    short_frame_count,
    jump_count,
    config_count
  };
  wire [CAPTURE_W-1:0] capture = {
    first_err_class, first_err_stream, first_err_addr, first_err_issue_ts, first_err_end_ts
  };

  // Expected capture, rebuilt: the lowest judged class and what its row names.
  logic [CAPTURE_W-1:0] expect_capture;
  logic [2:0] claim_index;
  always_comb begin
    claim_index = '0;
    for (int index = STREAMS - 1; index >= 0; index--) begin
      if (claim[index]) claim_index = 3'(index);
    end
    if (config_evt) begin
      expect_capture = {3'(ERR_CONFIG), config_stream, config_base, {(2 * TS_W) {1'b0}}};
    end else begin
      expect_capture = {
        class_raised[ERR_JUMP] ? 3'(ERR_JUMP)
          : class_raised[ERR_SHORT_FRAME] ? 3'(ERR_SHORT_FRAME)
          : class_raised[ERR_LOST] ? 3'(ERR_LOST) : 3'(ERR_BURST),
        claim_index,
        match_addr,
        match_issue_ts,
        match_end_ts
      };
    end
  end

  logic                      past_rst_n;
  logic                      past_clear;
  logic [   ERR_CLASSES-1:0] past_class_raised;
  logic [      COUNTERS-1:0] past_counter_event;
  logic [COUNTERS*CNT_W-1:0] past_counter_flat;
  logic [               5:0] past_err_sticky;
  logic                      past_first_err_valid;
  logic [     CAPTURE_W-1:0] past_capture;
  logic                      past_take;
  logic [     CAPTURE_W-1:0] past_expect_capture;

  always_ff @(posedge clk) begin
    past_rst_n           <= rst_n;
    past_clear           <= clear_sticky;
    past_class_raised    <= class_raised;
    past_counter_event   <= counter_event;
    past_counter_flat    <= counter_flat;
    past_err_sticky      <= err_sticky;
    past_first_err_valid <= first_err_valid;
    past_capture         <= capture;
    past_take            <= (clear_sticky || !first_err_valid) && (|class_raised[ERR_JUDGED-1:0]);
    past_expect_capture  <= expect_capture;
  end

  wire held_run = past_rst_n && !past_clear;
  wire after_clear = past_rst_n && past_clear;

  genvar counter;
  generate
    for (counter = 0; counter < COUNTERS; counter = counter + 1) begin : g_counter
      wire [CNT_W-1:0] count_now = counter_flat[counter*CNT_W+:CNT_W];
      wire [CNT_W-1:0] count_before = past_counter_flat[counter*CNT_W+:CNT_W];
      wire [CNT_W-1:0] count_step = CNT_W'(past_counter_event[counter]);

      a_counter_saturates :
      assert property (@(posedge clk) disable iff (!rst_n)
          held_run && (count_before == CNT_MAX) |-> count_now == CNT_MAX)
      else $error("dfs_status: counter %0d wrapped", counter);

      a_counter_step :
      assert property (@(posedge clk) disable iff (!rst_n)
          held_run && (count_before != CNT_MAX) |-> count_now == count_before + count_step)
      else
        $error(
            "dfs_status: counter %0d moved from %0d to %0d with event %0b",
            counter,
            count_before,
            count_now,
            past_counter_event[counter]
        );

      a_counter_after_clear :
      assert property (@(posedge clk) disable iff (!rst_n) after_clear |-> count_now == count_step)
      else $error("dfs_status: counter %0d is %0d after a clear", counter, count_now);
    end
  endgenerate

  a_one_transfer_class :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {|jump_flat, |short_flat, |lost_flat}
  ) && !(unplaced_evt && (claim != '0)))
  else $error("dfs_status: incompatible classes raised together");

  // The specification: every status output is 0 in the cycle after an edge with rst_n low.
  a_reset_values :
  assert property (@(posedge clk) disable iff (!rst_n) !past_rst_n |-> (err_pulse == '0)
      && (err_sticky == '0) && (counter_flat == '0) && !first_err_valid && (capture == '0))
  else $error("dfs_status: a status output not 0 in the cycle after reset");

  a_pulse_is_last_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) past_rst_n |-> err_pulse == past_class_raised)
  else $error("dfs_status: err_pulse %b, classes raised %b", err_pulse, past_class_raised);

  a_sticky_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      held_run |-> err_sticky == (past_err_sticky | past_class_raised))
  else
    $error(
        "dfs_status: sticky %b after %b with classes %b",
        err_sticky,
        past_err_sticky,
        past_class_raised
    );

  a_sticky_after_clear :
  assert property (@(posedge clk) disable iff (!rst_n) after_clear |-> err_sticky == past_class_raised)
  else
    $error("dfs_status: sticky %b after a clear, classes raised %b", err_sticky, past_class_raised);

  a_first_err_valid_iff_sticky :
  assert property (@(posedge clk) disable iff (!rst_n)
      first_err_valid == (|err_sticky[ERR_JUDGED-1:0]))
  else $error("dfs_status: first_err_valid %b with sticky flags %b", first_err_valid, err_sticky);

  a_first_err_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      held_run && past_first_err_valid |-> first_err_valid && (capture == past_capture))
  else $error("dfs_status: first-error capture changed while valid and not cleared");

  a_first_err_capture :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_rst_n && past_take |-> first_err_valid && (capture == past_expect_capture))
  else $error("dfs_status: first error captured wrongly");

  a_first_err_zero_when_invalid :
  assert property (@(posedge clk) disable iff (!rst_n) !first_err_valid |-> capture == '0)
  else $error("dfs_status: first-error fields not zero while invalid");

  a_first_err_class_sticky :
  assert property (@(posedge clk) disable iff (!rst_n)
      first_err_valid |-> (first_err_class < ERR_JUDGED) && err_sticky[first_err_class])
  else
    $error("dfs_status: first_err_class %0d not a raised class (%b)", first_err_class, err_sticky);

  c_clear_with_error :
  cover property (@(posedge clk) disable iff (!rst_n) clear_sticky && (class_raised != '0));
  c_config_with_transfer_class :
  cover property (@(posedge clk) disable iff (!rst_n)
      config_evt && (class_raised[ERR_BURST:ERR_JUMP] != '0));
  c_jump_with_burst :
  cover property (@(posedge clk) disable iff (!rst_n) (jump_flat != '0) && (burst_flat != '0));
  c_unplaced :
  cover property (@(posedge clk) disable iff (!rst_n) unplaced_evt);
  c_counter_saturated :
  cover property (@(posedge clk) disable iff (!rst_n) txn_count == CNT_MAX);

  // Meaningful in a four-state simulator or on a netlist.
  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) past_rst_n |-> !$isunknown(
      {err_pulse, err_sticky, counter_flat, first_err_valid, capture}
  ))
  else $error("dfs_status: unknown value on an output after reset");

endmodule

bind dfs_status dfs_status_checker #(
    .STREAMS(STREAMS),
    .ADDR_W (ADDR_W),
    .TS_W   (TS_W),
    .CNT_W  (CNT_W)
) u_dfs_status_checker (.*);
