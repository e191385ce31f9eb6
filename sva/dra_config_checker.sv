// dra_config_checker: the setting in force changes only at an apply and then
// holds the figures of the setting on the pins; validity and the mode figures
// follow the specification's formulas; the figures in force stay in range.
module dra_config_checker #(
    parameter int INTERVAL_W = 16,
    parameter int DEBT_W     = 7
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  cfg_apply,
    input logic [INTERVAL_W-1:0] cfg_interval,
    input logic [           1:0] cfg_fgr_mode,
    input logic [           3:0] cfg_postpone_limit,
    input logic [           3:0] cfg_pullin_limit,
    input logic                  new_valid,
    input logic [           1:0] new_shift,
    input logic [    DEBT_W-1:0] new_d_hi,
    input logic [    DEBT_W-1:0] new_d_lo,
    input logic                  config_evt,
    input logic                  applied,
    input logic                  tracking,
    input logic                  cfg_bad,
    input logic [           1:0] cur_shift,
    input logic [INTERVAL_W-1:0] cur_interval_m1,
    input logic [    DEBT_W-1:0] cur_lim_hi,
    input logic [    DEBT_W-1:0] cur_lim_lo
);

  // The specification's formulas, written from its text.
  logic [           1:0] expect_shift;
  logic [INTERVAL_W-1:0] expect_interval;
  logic                  expect_valid;
  int                    expect_d_hi;
  int                    expect_d_lo;

  always_comb begin
    expect_shift = (cfg_fgr_mode == 2'd3) ? 2'd0 : cfg_fgr_mode;
    expect_interval = cfg_interval >> expect_shift;
    expect_valid    = (cfg_fgr_mode != 2'd3) && (cfg_postpone_limit <= 4'd8)
                      && (cfg_pullin_limit <= 4'd8) && (expect_interval != '0)
                      && (int'(cfg_interval) % (1 << expect_shift) == 0);
    expect_d_hi = int'(cfg_postpone_limit) * (1 << expect_shift);
    expect_d_lo = -(int'(cfg_pullin_limit) * (1 << expect_shift));
  end

  logic past_rst_n;
  logic past_apply;
  logic past_valid;
  logic [1:0] past_shift;
  logic [INTERVAL_W-1:0] past_interval;
  logic [DEBT_W-1:0] past_d_hi;
  logic [DEBT_W-1:0] past_d_lo;
  logic [INTERVAL_W+DEBT_W*2+4:0] past_in_force;
  wire [INTERVAL_W+DEBT_W*2+4:0] in_force = {
    applied, tracking, cfg_bad, cur_shift, cur_interval_m1, cur_lim_hi, cur_lim_lo
  };

  always_ff @(posedge clk) begin
    past_rst_n    <= rst_n;
    past_apply    <= cfg_apply;
    past_valid    <= expect_valid;
    past_shift    <= expect_shift;
    past_interval <= expect_interval;
    past_d_hi     <= new_d_hi;
    past_d_lo     <= new_d_lo;
    past_in_force <= in_force;
  end

  wire signed [DEBT_W-1:0] lim_hi_s = cur_lim_hi;
  wire signed [DEBT_W-1:0] lim_lo_s = cur_lim_lo;

  a_new_setting :
  assert property (@(posedge clk) disable iff (!rst_n)
      (new_valid == expect_valid) && (new_shift == expect_shift)
      && (int'($signed(
      new_d_hi
  )) == expect_d_hi) && (int'($signed(
      new_d_lo
  )) == expect_d_lo))
  else
    $error(
        "dra_config: new setting valid %b shift %0d hi %0d lo %0d, expected %b %0d %0d %0d",
        new_valid,
        new_shift,
        $signed(
            new_d_hi
        ),
        $signed(
            new_d_lo
        ),
        expect_valid,
        expect_shift,
        expect_d_hi,
        expect_d_lo
    );

  a_config_evt :
  assert property (@(posedge clk) disable iff (!rst_n) config_evt == (cfg_apply && !expect_valid))
  else
    $error("dra_config: config_evt %b with apply %b valid %b", config_evt, cfg_apply, expect_valid);

  a_held_without_apply :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_rst_n && !past_apply |-> in_force == past_in_force)
  else $error("dra_config: the setting in force changed without an apply");

  a_taken_at_apply :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_rst_n && past_apply
      |-> applied && (tracking == past_valid) && (cfg_bad == !past_valid)
          && (cur_shift == past_shift) && (cur_interval_m1 == past_interval - 1'b1)
          && (cur_lim_hi == past_d_hi + 1'b1) && (cur_lim_lo == past_d_lo))
  else $error("dra_config: the setting in force is not the one on the pins at the apply");

  a_zero_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n) !past_rst_n |-> in_force == '0)
  else $error("dra_config: setting in force not cleared by reset");

  a_bad_is_applied_untracked :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_bad == (applied && !tracking))
  else $error("dra_config: cfg_bad %b, applied %b, tracking %b", cfg_bad, applied, tracking);

  // Largest limit 8 times the largest factor 4: the debt range fits DEBT_W.
  a_figures_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      tracking |-> (cur_shift <= 2'd2) && (lim_hi_s >= 1) && (lim_hi_s <= 33)
          && (lim_lo_s <= 0) && (lim_lo_s >= -32) && (cur_interval_m1 != '1))
  else
    $error(
        "dra_config: figures out of range: shift %0d lim_hi %0d lim_lo %0d",
        cur_shift,
        lim_hi_s,
        lim_lo_s
    );

  // Meaningful in a four-state simulator or on a netlist.
  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) past_rst_n |-> !$isunknown(
      {applied, tracking, cfg_bad}
  ))
  else $error("dra_config: unknown control output after reset");

  c_apply_valid :
  cover property (@(posedge clk) disable iff (!rst_n) cfg_apply && new_valid);
  c_apply_reserved_mode :
  cover property (@(posedge clk) disable iff (!rst_n) cfg_apply && (cfg_fgr_mode == 2'd3));
  c_apply_limit_high :
  cover property (@(posedge clk) disable iff (!rst_n)
      cfg_apply && ((cfg_postpone_limit > 4'd8) || (cfg_pullin_limit > 4'd8)));
  c_apply_zero_interval :
  cover property (@(posedge clk) disable iff (!rst_n)
      cfg_apply && (cfg_fgr_mode != 2'd3) && (expect_interval == '0));
  c_apply_interval_remainder_2x :
  cover property (@(posedge clk) disable iff (!rst_n)
      cfg_apply && (cfg_fgr_mode == 2'd1) && cfg_interval[0]);
  c_apply_interval_remainder_4x :
  cover property (@(posedge clk) disable iff (!rst_n)
      cfg_apply && (cfg_fgr_mode == 2'd2) && (cfg_interval[1:0] != 2'd0));
  // One cover per mode, outside a generate loop so each is its own point.
  c_tracked_1x :
  cover property (@(posedge clk) disable iff (!rst_n) tracking && (cur_shift == 2'd0));
  c_tracked_2x :
  cover property (@(posedge clk) disable iff (!rst_n) tracking && (cur_shift == 2'd1));
  c_tracked_4x :
  cover property (@(posedge clk) disable iff (!rst_n) tracking && (cur_shift == 2'd2));

endmodule

bind dra_config dra_config_checker #(
    .INTERVAL_W(INTERVAL_W),
    .DEBT_W    (DEBT_W)
) u_dra_config_checker (.*);
