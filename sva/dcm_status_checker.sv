// dcm_status_checker: bound assertions on the status unit. Counters move by at
// most one, only up, and saturate; sticky flags hold until a clear; the first-
// error capture holds while valid; the time stamp counts; outputs are known.
module dcm_status_checker #(
    parameter BA_W  = 4,
    parameter TS_W  = 16,
    parameter CNT_W = 16
) (
    input logic             clk,
    input logic             rst_n,
    input logic             clear_sticky,
    input logic [ BA_W-1:0] cmd_bank,
    input logic             illegal_evt,
    input logic             conflict_evt,
    input logic             orphan_evt,
    input logic             overflow_evt,
    input logic             incomplete_evt,
    input logic [ BA_W-1:0] incomplete_bank,
    input logic             divergence_evt,
    input logic [ BA_W-1:0] divergence_bank,
    input logic             rpt_load,
    input logic             rpt_abandoned,
    input logic             unjudged_evt,
    input logic [ TS_W-1:0] ts_now,
    input logic [      4:0] err_pulse,
    input logic [      4:0] err_sticky,
    input logic [CNT_W-1:0] illegal_cmd_count,
    input logic [CNT_W-1:0] orphan_data_count,
    input logic [CNT_W-1:0] overflow_count,
    input logic [CNT_W-1:0] data_incomplete_count,
    input logic [CNT_W-1:0] divergence_count,
    input logic [CNT_W-1:0] completed_count,
    input logic [CNT_W-1:0] abandoned_count,
    input logic [CNT_W-1:0] unjudged_strobe_count,
    input logic             first_err_valid,
    input logic [      2:0] first_err_class,
    input logic [ BA_W-1:0] first_err_bank,
    input logic [ TS_W-1:0] first_err_ts,
    input logic             consistency_err,
    input logic [ BA_W-1:0] consistency_bank
);

  `include "dcm_defs.vh"

  localparam COUNTERS = ERR_CLASSES + 3;
  localparam [CNT_W-1:0] CNT_MAX = {CNT_W{1'b1}};

  // The classes and counter events rebuilt here from the unit's inputs.
  wire [ERR_CLASSES-1:0] class_raised = {
    divergence_evt, incomplete_evt, overflow_evt, orphan_evt, illegal_evt || conflict_evt
  };
  wire [COUNTERS-1:0] counter_event = {
    unjudged_evt, rpt_load && rpt_abandoned, rpt_load && !rpt_abandoned, class_raised
  };
  wire [COUNTERS*CNT_W-1:0] counter_flat = {
    unjudged_strobe_count,
    abandoned_count,
    completed_count,
    divergence_count,
    data_incomplete_count,
    overflow_count,
    orphan_data_count,
    illegal_cmd_count
  };

  // Values at the previous edge: each property compares what the unit holds
  // now with what it held and saw one cycle earlier.
  logic past_rst_n;
  logic past_clear;
  logic [ERR_CLASSES-1:0] past_class_raised;
  logic [COUNTERS-1:0] past_counter_event;
  logic [COUNTERS*CNT_W-1:0] past_counter_flat;
  logic [4:0] past_err_sticky;
  logic past_first_err_valid;
  logic [2:0] past_first_err_class;
  logic [BA_W-1:0] past_first_err_bank;
  logic [TS_W-1:0] past_first_err_ts;
  logic past_consistency_err;
  logic [BA_W-1:0] past_consistency_bank;
  logic [BA_W-1:0] past_divergence_bank;
  logic [TS_W-1:0] past_ts_now;
  logic past_capture;
  logic [2:0] past_expect_class;
  logic [BA_W-1:0] past_expect_bank;
  logic past_bank_capture;

  // Expected capture: the lowest class raised and the bank its row names.
  logic [2:0] expect_class;
  logic [BA_W-1:0] expect_bank;
  always_comb begin
    expect_class = '0;
    expect_bank  = '0;
    if (class_raised[ERR_ILLEGAL_CMD]) begin
      expect_class = 3'(ERR_ILLEGAL_CMD);
      expect_bank  = cmd_bank;
    end else if (class_raised[ERR_ORPHAN_DATA]) begin
      expect_class = 3'(ERR_ORPHAN_DATA);
    end else if (class_raised[ERR_OVERFLOW]) begin
      expect_class = 3'(ERR_OVERFLOW);
      expect_bank  = cmd_bank;
    end else if (class_raised[ERR_DATA_INCOMPLETE]) begin
      expect_class = 3'(ERR_DATA_INCOMPLETE);
      expect_bank  = incomplete_bank;
    end else if (class_raised[ERR_DIVERGENCE]) begin
      expect_class = 3'(ERR_DIVERGENCE);
      expect_bank  = divergence_bank;
    end
  end

  always_ff @(posedge clk) begin
    past_rst_n            <= rst_n;
    past_clear            <= clear_sticky;
    past_class_raised     <= class_raised;
    past_counter_event    <= counter_event;
    past_counter_flat     <= counter_flat;
    past_err_sticky       <= err_sticky;
    past_first_err_valid  <= first_err_valid;
    past_first_err_class  <= first_err_class;
    past_first_err_bank   <= first_err_bank;
    past_first_err_ts     <= first_err_ts;
    past_consistency_err  <= consistency_err;
    past_consistency_bank <= consistency_bank;
    past_divergence_bank  <= divergence_bank;
    past_ts_now           <= ts_now;
    past_capture          <= (clear_sticky || !first_err_valid) && (|class_raised);
    past_expect_class     <= expect_class;
    past_expect_bank      <= expect_bank;
    past_bank_capture     <= divergence_evt && (clear_sticky || !consistency_err);
  end

  // "Updated normally" at this edge: out of reset now and at the previous
  // edge, and no clear at the previous edge.
  wire held_run = past_rst_n && !past_clear;
  wire after_clear = past_rst_n && past_clear;

  genvar counter;
  generate
    for (counter = 0; counter < COUNTERS; counter = counter + 1) begin : g_counter
      wire [CNT_W-1:0] count_now = counter_flat[counter*CNT_W+:CNT_W];
      wire [CNT_W-1:0] count_before = past_counter_flat[counter*CNT_W+:CNT_W];
      wire [CNT_W-1:0] count_step = CNT_W'(past_counter_event[counter]);

      a_counter_no_decrease :
      assert property (@(posedge clk) disable iff (!rst_n) held_run |-> count_now >= count_before)
      else
        $error(
            "dcm_status: counter %0d went down from %0d to %0d without a clear",
            counter,
            count_before,
            count_now
        );

      a_counter_saturates :
      assert property (@(posedge clk) disable iff (!rst_n)
          held_run && (count_before == CNT_MAX) |-> count_now == CNT_MAX)
      else $error("dcm_status: counter %0d wrapped", counter);

      a_counter_step :
      assert property (@(posedge clk) disable iff (!rst_n)
          held_run && (count_before != CNT_MAX) |-> count_now == count_before + count_step)
      else
        $error(
            "dcm_status: counter %0d moved from %0d to %0d with event %0b",
            counter,
            count_before,
            count_now,
            past_counter_event[counter]
        );

      a_counter_after_clear :
      assert property (@(posedge clk) disable iff (!rst_n) after_clear |-> count_now == count_step)
      else
        $error(
            "dcm_status: counter %0d is %0d after a clear with event %0b",
            counter,
            count_now,
            past_counter_event[counter]
        );
    end
  endgenerate

  a_pulse_is_last_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) past_rst_n |-> err_pulse == past_class_raised)
  else $error("dcm_status: err_pulse %b, classes raised %b", err_pulse, past_class_raised);

  a_sticky_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      held_run |-> (err_sticky & past_err_sticky) == past_err_sticky)
  else
    $error(
        "dcm_status: sticky flag dropped without a clear: %b -> %b", past_err_sticky, err_sticky
    );

  a_sticky_after_clear :
  assert property (@(posedge clk) disable iff (!rst_n) after_clear |-> err_sticky == past_class_raised)
  else
    $error("dcm_status: sticky %b after a clear, classes raised %b", err_sticky, past_class_raised);

  a_pulse_implies_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) (err_pulse & ~err_sticky) == '0)
  else $error("dcm_status: pulse %b without its sticky flag %b", err_pulse, err_sticky);

  a_first_err_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      held_run && past_first_err_valid
      |-> first_err_valid && (first_err_class == past_first_err_class)
          && (first_err_bank == past_first_err_bank) && (first_err_ts == past_first_err_ts))
  else $error("dcm_status: first-error capture changed while valid and not cleared");

  a_first_err_valid_iff_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) first_err_valid == (|err_sticky))
  else $error("dcm_status: first_err_valid %b with sticky flags %b", first_err_valid, err_sticky);

  a_first_err_class_sticky :
  assert property (@(posedge clk) disable iff (!rst_n)
      first_err_valid |-> (first_err_class < ERR_CLASSES) && err_sticky[first_err_class])
  else
    $error("dcm_status: first_err_class %0d not a raised class (%b)", first_err_class, err_sticky);

  a_first_err_zero_when_invalid :
  assert property (@(posedge clk) disable iff (!rst_n)
      !first_err_valid |-> (first_err_class == '0) && (first_err_bank == '0) && (first_err_ts == '0))
  else $error("dcm_status: first-error fields not zero while invalid");

  a_first_err_capture :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_rst_n && past_capture
      |-> first_err_valid && (first_err_class == past_expect_class)
          && (first_err_bank == past_expect_bank) && (first_err_ts == past_ts_now))
  else
    $error(
        "dcm_status: first error captured as class %0d bank %0d ts %0d, expected %0d %0d %0d",
        first_err_class,
        first_err_bank,
        first_err_ts,
        past_expect_class,
        past_expect_bank,
        past_ts_now
    );

  a_first_err_cleared :
  assert property (@(posedge clk) disable iff (!rst_n)
      after_clear && (past_class_raised == '0) |-> !first_err_valid)
  else $error("dcm_status: first-error capture survived a clear with no error");

  a_consistency_is_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) consistency_err == err_sticky[ERR_DIVERGENCE])
  else $error("dcm_status: consistency_err differs from the divergence sticky flag");

  a_consistency_bank_capture :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_rst_n && past_bank_capture |-> consistency_bank == past_divergence_bank)
  else
    $error(
        "dcm_status: consistency_bank %0d, divergent bank was %0d",
        consistency_bank,
        past_divergence_bank
    );

  a_consistency_bank_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      held_run && past_consistency_err |-> consistency_bank == past_consistency_bank)
  else $error("dcm_status: consistency_bank changed while captured");

  a_consistency_bank_cleared :
  assert property (@(posedge clk) disable iff (!rst_n)
      after_clear && !past_class_raised[ERR_DIVERGENCE] |-> consistency_bank == '0)
  else $error("dcm_status: consistency_bank %0d after a clear", consistency_bank);

  a_ts_counts :
  assert property (@(posedge clk) disable iff (!rst_n) past_rst_n |-> ts_now == past_ts_now + 1'b1)
  else $error("dcm_status: time stamp %0d after %0d", ts_now, past_ts_now);

  a_ts_zero_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n) !past_rst_n |-> ts_now == '0)
  else $error("dcm_status: time stamp %0d on the first cycle after reset", ts_now);

  // Meaningful in a four-state simulator or on a netlist; Verilator is
  // two-state and cannot produce an unknown value here.
  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) past_rst_n |-> !$isunknown(
      {
        ts_now,
        err_pulse,
        err_sticky,
        counter_flat,
        first_err_valid,
        first_err_class,
        first_err_bank,
        first_err_ts,
        consistency_err,
        consistency_bank
      }
  ))
  else $error("dcm_status: unknown value on an output after reset");

endmodule

bind dcm_status dcm_status_checker #(
    .BA_W (BA_W),
    .TS_W (TS_W),
    .CNT_W(CNT_W)
) u_dcm_status_checker (.*);
