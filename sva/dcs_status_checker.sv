// dcs_status_checker: bound assertions on the status unit. Counters step by
// one and saturate, a clear keeps the events of its own cycle, sticky flags
// hold, the first-error capture takes the lowest class and then holds, the
// smallest spacings only fall, and the time stamp counts.
module dcs_status_checker #(
    parameter int BA_W  = 4,
    parameter int FIG_W = 8,
    parameter int TS_W  = 16,
    parameter int CNT_W = 16
) (
    input logic                clk,
    input logic                rst_n,
    input logic                clear_sticky,
    input logic                s2_cmd,
    input logic [    BA_W-1:0] s2_bank,
    input logic [    TS_W-1:0] s2_ts,
    input logic [        14:0] s2_observed,
    input logic [        14:0] s2_broken,
    input logic [15*FIG_W-1:0] s2_spacing_flat,
    input logic [   FIG_W-1:0] s2_low_spacing,
    input logic                overflow_evt,
    input logic [    TS_W-1:0] ts_now,
    input logic [        15:0] err_pulse,
    input logic [        15:0] err_sticky,
    input logic [16*CNT_W-1:0] err_count,
    input logic [   CNT_W-1:0] cmd_count,
    input logic                first_err_valid,
    input logic [         3:0] first_err_class,
    input logic [    BA_W-1:0] first_err_bank,
    input logic [   FIG_W-1:0] first_err_spacing,
    input logic [    TS_W-1:0] first_err_ts,
    input logic [15*FIG_W-1:0] min_spacing
);

  localparam int RULES = 15;
  localparam int CLASSES = 16;
  localparam int COUNTERS = CLASSES + 1;
  localparam logic [CNT_W-1:0] CNT_MAX = '1;
  localparam logic [FIG_W-1:0] AGE_MAX = '1;

  logic [CLASSES-1:0] raised;
  logic [COUNTERS-1:0] counter_event;
  logic [COUNTERS*CNT_W-1:0] counter_flat;
  assign raised = {overflow_evt, s2_broken};
  assign counter_event = {s2_cmd, raised};
  assign counter_flat = {cmd_count, err_count};

  logic [3:0] expect_class;
  always_comb begin
    expect_class = '0;
    for (int cls = CLASSES - 1; cls >= 0; cls--) begin
      if (raised[cls]) expect_class = 4'(cls);
    end
  end

  logic                      past_rst_n;
  logic                      past_clear;
  logic [       CLASSES-1:0] past_raised;
  logic [      COUNTERS-1:0] past_counter_event;
  logic [COUNTERS*CNT_W-1:0] past_counter_flat;
  logic [       CLASSES-1:0] past_sticky;
  logic                      past_first_valid;
  logic [               3:0] past_first_class;
  logic [          BA_W-1:0] past_first_bank;
  logic [         FIG_W-1:0] past_first_spacing;
  logic [          TS_W-1:0] past_first_ts;
  logic                      past_capture;
  logic [               3:0] past_expect_class;
  logic [          BA_W-1:0] past_s2_bank;
  logic [         FIG_W-1:0] past_s2_low_spacing;
  logic [          TS_W-1:0] past_s2_ts;
  logic [         RULES-1:0] past_observed;
  logic [   RULES*FIG_W-1:0] past_spacing;
  logic [   RULES*FIG_W-1:0] past_min;
  logic [          TS_W-1:0] past_ts_now;
  always_ff @(posedge clk) begin
    past_rst_n          <= rst_n;
    past_clear          <= clear_sticky;
    past_raised         <= raised;
    past_counter_event  <= counter_event;
    past_counter_flat   <= counter_flat;
    past_sticky         <= err_sticky;
    past_first_valid    <= first_err_valid;
    past_first_class    <= first_err_class;
    past_first_bank     <= first_err_bank;
    past_first_spacing  <= first_err_spacing;
    past_first_ts       <= first_err_ts;
    past_capture        <= (clear_sticky || !first_err_valid) && (raised != '0);
    past_expect_class   <= expect_class;
    past_s2_bank        <= s2_bank;
    past_s2_low_spacing <= s2_low_spacing;
    past_s2_ts          <= s2_ts;
    past_observed       <= s2_observed;
    past_spacing        <= s2_spacing_flat;
    past_min            <= min_spacing;
    past_ts_now         <= ts_now;
  end

  wire held_run = rst_n && past_rst_n && !past_clear;
  wire after_clear = rst_n && past_rst_n && past_clear;
  wire after_reset = rst_n && !past_rst_n;

  for (genvar counter = 0; counter < COUNTERS; counter++) begin : g_counter
    a_counter_step :
    assert property (@(posedge clk) held_run
        |-> counter_flat[counter*CNT_W+:CNT_W] ==
            ((past_counter_flat[counter*CNT_W+:CNT_W] == CNT_MAX) ? CNT_MAX
             : past_counter_flat[counter*CNT_W+:CNT_W] + CNT_W'(past_counter_event[counter])))
    else
      $error(
          "dcs_status: counter %0d moved from %0d to %0d with event %b",
          counter,
          past_counter_flat[counter*CNT_W+:CNT_W],
          counter_flat[counter*CNT_W+:CNT_W],
          past_counter_event[counter]
      );

    a_counter_after_clear :
    assert property (@(posedge clk) after_clear
        |-> counter_flat[counter*CNT_W+:CNT_W] == CNT_W'(past_counter_event[counter]))
    else
      $error(
          "dcs_status: counter %0d is %0d after a clear",
          counter,
          counter_flat[counter*CNT_W+:CNT_W]
      );
  end

  for (genvar rule = 0; rule < RULES; rule++) begin : g_min
    a_min_falls :
    assert property (@(posedge clk) held_run
        |-> min_spacing[rule*FIG_W+:FIG_W] ==
            ((past_observed[rule] && (past_spacing[rule*FIG_W+:FIG_W] < past_min[rule*FIG_W+:FIG_W]))
             ? past_spacing[rule*FIG_W+:FIG_W] : past_min[rule*FIG_W+:FIG_W]))
    else $error("dcs_status: smallest spacing of rule %0d wrong", rule);

    a_min_after_clear :
    assert property (@(posedge clk) after_clear
        |-> min_spacing[rule*FIG_W+:FIG_W] ==
            (past_observed[rule] ? past_spacing[rule*FIG_W+:FIG_W] : AGE_MAX))
    else $error("dcs_status: smallest spacing of rule %0d wrong after a clear", rule);
  end

  a_reset_values :
  assert property (@(posedge clk) after_reset
      |-> (ts_now == '0) && (err_pulse == '0) && (err_sticky == '0) && (counter_flat == '0)
          && !first_err_valid && (min_spacing == {RULES{AGE_MAX}}))
  else $error("dcs_status: outputs not at their reset values");

  a_pulse_is_last_cycle :
  assert property (@(posedge clk) rst_n && past_rst_n |-> err_pulse == past_raised)
  else $error("dcs_status: err_pulse %b, classes raised %b", err_pulse, past_raised);

  a_sticky_holds :
  assert property (@(posedge clk) held_run |-> err_sticky == (past_sticky | past_raised))
  else
    $error("dcs_status: sticky %b after %b with %b raised", err_sticky, past_sticky, past_raised);

  a_sticky_after_clear :
  assert property (@(posedge clk) after_clear |-> err_sticky == past_raised)
  else $error("dcs_status: sticky %b after a clear, raised %b", err_sticky, past_raised);

  a_first_err_stable :
  assert property (@(posedge clk) held_run && past_first_valid
      |-> first_err_valid && (first_err_class == past_first_class)
          && (first_err_bank == past_first_bank) && (first_err_spacing == past_first_spacing)
          && (first_err_ts == past_first_ts))
  else $error("dcs_status: first-error capture changed while valid and not cleared");

  a_first_err_capture :
  assert property (@(posedge clk) rst_n && past_rst_n && past_capture
      |-> first_err_valid && (first_err_class == past_expect_class)
          && (first_err_bank == past_s2_bank) && (first_err_spacing == past_s2_low_spacing)
          && (first_err_ts == past_s2_ts))
  else
    $error(
        "dcs_status: first error captured as class %0d, expected %0d",
        first_err_class,
        past_expect_class
    );

  a_first_err_valid_iff_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) first_err_valid == (err_sticky != '0))
  else $error("dcs_status: first_err_valid %b with sticky flags %b", first_err_valid, err_sticky);

  a_first_err_zero_when_invalid :
  assert property (@(posedge clk) disable iff (!rst_n)
      !first_err_valid |-> (first_err_class == '0) && (first_err_bank == '0)
                           && (first_err_spacing == '0) && (first_err_ts == '0))
  else $error("dcs_status: first-error fields not 0 while invalid");

  a_overflow_with_rule :
  assert property (@(posedge clk) disable iff (!rst_n) overflow_evt |-> (s2_broken != '0))
  else $error("dcs_status: overflow without a broken rule");

  a_ts_counts :
  assert property (@(posedge clk) rst_n && past_rst_n |-> ts_now == past_ts_now + 1'b1)
  else $error("dcs_status: time stamp %0d after %0d", ts_now, past_ts_now);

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
        first_err_spacing,
        first_err_ts,
        min_spacing
      }
  ))
  else $error("dcs_status: unknown value on an output after reset");

  c_clear_with_event :
  cover property (@(posedge clk) disable iff (!rst_n) clear_sticky && (raised != '0));
  c_counter_saturated :
  cover property (@(posedge clk) disable iff (!rst_n) err_count[CNT_W-1:0] == CNT_MAX);

endmodule

bind dcs_status dcs_status_checker #(
    .BA_W (BA_W),
    .FIG_W(FIG_W),
    .TS_W (TS_W),
    .CNT_W(CNT_W)
) u_dcs_status_checker (.*);
