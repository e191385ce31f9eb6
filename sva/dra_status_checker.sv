// dra_status_checker: counters move by at most one, only up, and saturate;
// sticky flags hold until a clear and a clear loses no event; the first-error
// capture and the worst debt follow their rules; outputs are known.
module dra_status_checker #(
    parameter int BA_W   = 4,
    parameter int DEBT_W = 7,
    parameter int TS_W   = 16,
    parameter int CNT_W  = 16
) (
    input logic              clk,
    input logic              rst_n,
    input logic              clear_sticky,
    input logic              cfg_apply,
    input logic              tracking,
    input logic [       1:0] cur_shift,
    input logic [       1:0] new_shift,
    input logic              cmd_ref,
    input logic              overdue_evt,
    input logic              excess_evt,
    input logic              bank_open_evt,
    input logic              config_evt,
    input logic [  BA_W-1:0] open_bank,
    input logic [DEBT_W-1:0] lo_raw,
    input logic [DEBT_W-1:0] hi_raw,
    input logic [       3:0] err_pulse,
    input logic [       3:0] err_sticky,
    input logic [ CNT_W-1:0] overdue_count,
    input logic [ CNT_W-1:0] excess_count,
    input logic [ CNT_W-1:0] bank_open_count,
    input logic [ CNT_W-1:0] config_count,
    input logic [ CNT_W-1:0] refresh_count,
    input logic [DEBT_W-1:0] worst_debt,
    input logic              first_err_valid,
    input logic [       1:0] first_err_class,
    input logic [  BA_W-1:0] first_err_bank,
    input logic [DEBT_W-1:0] first_err_lo,
    input logic [DEBT_W-1:0] first_err_hi,
    input logic [  TS_W-1:0] first_err_ts,
    input logic [  TS_W-1:0] ts_reg
);

  localparam int COUNTERS = 5;
  localparam logic [CNT_W-1:0] CNT_MAX = '1;
  localparam logic [DEBT_W-1:0] DEBT_NONE = {1'b1, {(DEBT_W - 1) {1'b0}}};

  wire [3:0] class_raised = {config_evt, bank_open_evt, excess_evt, overdue_evt};
  wire [COUNTERS-1:0] counter_event = {cmd_ref, class_raised};
  wire [COUNTERS*CNT_W-1:0] counter_flat = {
    refresh_count, config_count, bank_open_count, excess_count, overdue_count
  };

  // Expected capture: the lowest class raised; only BANK_OPEN names a bank.
  logic [1:0] expect_class;
  always_comb begin
    expect_class = 2'd0;
    for (int class_code = 3; class_code >= 0; class_code--) begin
      if (class_raised[class_code]) expect_class = 2'(class_code);
    end
  end
  wire [BA_W-1:0] expect_bank = (expect_class == 2'd2) ? open_bank : '0;

  // The worst debt as an integer (NONE as itself), and its next value from
  // the specification's two steps.
  localparam int WORST_NONE = -(1 << (DEBT_W - 1));
  int worst_int, seen_int, expect_worst, past_expect_worst, past_worst_int;
  always_comb begin
    worst_int = int'($signed(worst_debt));
    if (clear_sticky) seen_int = tracking ? int'($signed(lo_raw)) : WORST_NONE;
    else if (tracking && (int'($signed(lo_raw)) > worst_int)) seen_int = int'($signed(lo_raw));
    else seen_int = worst_int;
    expect_worst = seen_int;
    if (cfg_apply && (seen_int != WORST_NONE)) begin
      if (new_shift >= cur_shift) expect_worst = seen_int * (1 << (new_shift - cur_shift));
      else expect_worst = -floor_div(-seen_int, 1 << (cur_shift - new_shift));
      expect_worst = (expect_worst > 34) ? 34 : (expect_worst < -33) ? -33 : expect_worst;
    end
  end

  function automatic int floor_div(int value, int divisor);
    return (value >= 0) ? value / divisor : -((-value + divisor - 1) / divisor);
  endfunction

  logic past_rst_n, past_clear, past_capture;
  logic [3:0] past_class_raised, past_err_sticky;
  logic [COUNTERS-1:0] past_counter_event;
  logic [COUNTERS*CNT_W-1:0] past_counter_flat;
  logic [1:0] past_expect_class;
  logic [BA_W-1:0] past_expect_bank;
  logic [DEBT_W-1:0] past_lo_raw, past_hi_raw;
  logic [TS_W-1:0] past_ts;
  logic past_first_err_valid;
  logic [2+BA_W+DEBT_W*2+TS_W-1:0] past_capture_fields;
  wire [2+BA_W+DEBT_W*2+TS_W-1:0] capture_fields = {
    first_err_class, first_err_bank, first_err_lo, first_err_hi, first_err_ts
  };

  always_ff @(posedge clk) begin
    past_rst_n           <= rst_n;
    past_clear           <= clear_sticky;
    past_capture         <= (clear_sticky || !first_err_valid) && (|class_raised);
    past_class_raised    <= class_raised;
    past_err_sticky      <= err_sticky;
    past_counter_event   <= counter_event;
    past_counter_flat    <= counter_flat;
    past_expect_class    <= expect_class;
    past_expect_bank     <= expect_bank;
    past_lo_raw          <= lo_raw;
    past_hi_raw          <= hi_raw;
    past_worst_int       <= worst_int;
    past_expect_worst    <= expect_worst;
    past_ts              <= ts_reg;
    past_first_err_valid <= first_err_valid;
    past_capture_fields  <= capture_fields;
  end

  wire held_run = past_rst_n && !past_clear;
  wire after_clear = past_rst_n && past_clear;

  for (genvar counter = 0; counter < COUNTERS; counter++) begin : g_counter
    wire [CNT_W-1:0] count_now = counter_flat[counter*CNT_W+:CNT_W];
    wire [CNT_W-1:0] count_before = past_counter_flat[counter*CNT_W+:CNT_W];
    wire [CNT_W-1:0] count_step = CNT_W'(past_counter_event[counter]);

    a_counter_saturates :
    assert property (@(posedge clk) disable iff (!rst_n)
        held_run && (count_before == CNT_MAX) |-> count_now == CNT_MAX)
    else $error("dra_status: counter %0d wrapped", counter);

    a_counter_step :
    assert property (@(posedge clk) disable iff (!rst_n)
        held_run && (count_before != CNT_MAX) |-> count_now == count_before + count_step)
    else
      $error(
          "dra_status: counter %0d moved from %0d to %0d with event %0b",
          counter,
          count_before,
          count_now,
          past_counter_event[counter]
      );

    a_counter_after_clear :
    assert property (@(posedge clk) disable iff (!rst_n) after_clear |-> count_now == count_step)
    else $error("dra_status: counter %0d is %0d after a clear", counter, count_now);
  end

  a_pulse_is_last_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) past_rst_n |-> err_pulse == past_class_raised)
  else $error("dra_status: err_pulse %b, classes raised %b", err_pulse, past_class_raised);

  a_sticky_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      held_run |-> err_sticky == (past_err_sticky | past_class_raised))
  else
    $error(
        "dra_status: sticky %b after %b with classes %b",
        err_sticky,
        past_err_sticky,
        past_class_raised
    );

  a_sticky_after_clear :
  assert property (@(posedge clk) disable iff (!rst_n) after_clear |-> err_sticky == past_class_raised)
  else
    $error("dra_status: sticky %b after a clear, classes raised %b", err_sticky, past_class_raised);

  a_first_err_valid_iff_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) first_err_valid == (|err_sticky))
  else $error("dra_status: first_err_valid %b with sticky flags %b", first_err_valid, err_sticky);

  a_first_err_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      held_run && past_first_err_valid |-> first_err_valid && (capture_fields == past_capture_fields))
  else $error("dra_status: first-error capture changed while valid and not cleared");

  a_first_err_capture :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_rst_n && past_capture
      |-> first_err_valid && (first_err_class == past_expect_class)
          && (first_err_bank == past_expect_bank) && (first_err_lo == past_lo_raw)
          && (first_err_hi == past_hi_raw) && (first_err_ts == past_ts))
  else
    $error(
        "dra_status: first error captured as class %0d bank %0d, expected %0d %0d",
        first_err_class,
        first_err_bank,
        past_expect_class,
        past_expect_bank
    );

  a_first_err_zero_when_invalid :
  assert property (@(posedge clk) disable iff (!rst_n) !first_err_valid |-> capture_fields == '0)
  else $error("dra_status: first-error fields not zero while invalid");

  // The worst debt: NONE after a reset, afresh after a clear, else the max;
  // at an apply rescaled as the greatest debt is, never down, then saturated.
  a_worst_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n) !past_rst_n |-> worst_debt == DEBT_NONE)
  else $error("dra_status: worst debt %0d after reset", $signed(worst_debt));

  a_worst_update :
  assert property (@(posedge clk) disable iff (!rst_n) past_rst_n |-> worst_int == past_expect_worst)
  else
    $error(
        "dra_status: worst debt %0d, expected %0d (before %0d, lo_raw %0d)",
        worst_int,
        past_expect_worst,
        past_worst_int,
        $signed(
            past_lo_raw
        )
    );

  a_worst_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (worst_debt == DEBT_NONE) || ((worst_int >= -33) && (worst_int <= 34)))
  else $error("dra_status: worst debt %0d outside the debt range", worst_int);

  a_ts_counts :
  assert property (@(posedge clk) disable iff (!rst_n) past_rst_n |-> ts_reg == past_ts + 1'b1)
  else $error("dra_status: time stamp %0d after %0d", ts_reg, past_ts);

  a_zero_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
      !past_rst_n |-> (ts_reg == '0) && (err_pulse == '0) && (err_sticky == '0)
          && (counter_flat == '0) && !first_err_valid)
  else $error("dra_status: status not cleared by reset");

  // Meaningful in a four-state simulator or on a netlist.
  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) past_rst_n |-> !$isunknown(
      {err_pulse, err_sticky, counter_flat, worst_debt, first_err_valid, capture_fields}
  ))
  else $error("dra_status: unknown value on an output after reset");

  // One cover per class and counter, outside a generate loop so each is its
  // own point.
  c_overdue_raised :
  cover property (@(posedge clk) disable iff (!rst_n) class_raised[0]);
  c_overdue_in_clear :
  cover property (@(posedge clk) disable iff (!rst_n) clear_sticky && class_raised[0]);
  c_excess_raised :
  cover property (@(posedge clk) disable iff (!rst_n) class_raised[1]);
  c_excess_in_clear :
  cover property (@(posedge clk) disable iff (!rst_n) clear_sticky && class_raised[1]);
  c_bank_open_raised :
  cover property (@(posedge clk) disable iff (!rst_n) class_raised[2]);
  c_bank_open_in_clear :
  cover property (@(posedge clk) disable iff (!rst_n) clear_sticky && class_raised[2]);
  c_config_raised :
  cover property (@(posedge clk) disable iff (!rst_n) class_raised[3]);
  c_config_in_clear :
  cover property (@(posedge clk) disable iff (!rst_n) clear_sticky && class_raised[3]);
  c_overdue_count_saturated :
  cover property (@(posedge clk) disable iff (!rst_n) overdue_count == CNT_MAX);
  c_excess_count_saturated :
  cover property (@(posedge clk) disable iff (!rst_n) excess_count == CNT_MAX);
  c_bank_open_count_saturated :
  cover property (@(posedge clk) disable iff (!rst_n) bank_open_count == CNT_MAX);
  c_config_count_saturated :
  cover property (@(posedge clk) disable iff (!rst_n) config_count == CNT_MAX);
  c_refresh_count_saturated :
  cover property (@(posedge clk) disable iff (!rst_n) refresh_count == CNT_MAX);
  c_excess_and_bank_open :
  cover property (@(posedge clk) disable iff (!rst_n) excess_evt && bank_open_evt);
  c_config_with_judgement :
  cover property (@(posedge clk) disable iff (!rst_n) config_evt && (overdue_evt || excess_evt));
  c_worst_rescaled_up :
  cover property (@(posedge clk) disable iff (!rst_n)
      cfg_apply && (new_shift > cur_shift) && (seen_int != WORST_NONE) && (seen_int != 0));
  c_worst_rescaled_down_rounded :
  cover property (@(posedge clk) disable iff (!rst_n)
      cfg_apply && (new_shift < cur_shift) && (seen_int != WORST_NONE)
          && (seen_int % (1 << (cur_shift - new_shift)) != 0));
  c_worst_saturated :
  cover property (@(posedge clk) disable iff (!rst_n)
      cfg_apply && (seen_int != WORST_NONE) && (new_shift > cur_shift)
          && (seen_int * (1 << (new_shift - cur_shift)) > 34));
  c_worst_none_at_apply :
  cover property (@(posedge clk) disable iff (!rst_n)
      cfg_apply && (new_shift != cur_shift) && (seen_int == WORST_NONE));
  c_apply_with_clear :
  cover property (@(posedge clk) disable iff (!rst_n) cfg_apply && clear_sticky);
  c_ts_wraps :
  cover property (@(posedge clk) disable iff (!rst_n) past_rst_n && (ts_reg == '0));

endmodule

bind dra_status dra_status_checker #(
    .BA_W  (BA_W),
    .DEBT_W(DEBT_W),
    .TS_W  (TS_W),
    .CNT_W (CNT_W)
) u_dra_status_checker (.*);
