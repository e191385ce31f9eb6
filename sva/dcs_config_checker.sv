// dcs_config_checker: bound assertions on the configuration registers. They
// change only at an apply, nothing is judged before the first, a zero figure
// is flagged and never judged, and the registers are known after reset.
module dcs_config_checker #(
    parameter int FIG_W = 8
) (
    input logic                clk,
    input logic                rst_n,
    input logic                cfg_apply,
    input logic [        14:0] cfg_rule_en,
    input logic [15*FIG_W-1:0] cfg_figures,
    input logic [        14:0] judge_en,
    input logic [15*FIG_W-1:0] fig_flat,
    input logic                cfg_applied,
    input logic [        14:0] cfg_err
);

  localparam int RULES = 15;

  logic [RULES-1:0] fig_zero;
  always_comb begin
    for (int rule = 0; rule < RULES; rule++) begin
      fig_zero[rule] = (fig_flat[rule*FIG_W+:FIG_W] == '0);
    end
  end

  logic                   past_rst_n;
  logic                   past_apply;
  logic [      RULES-1:0] past_rule_en;
  logic [RULES*FIG_W-1:0] past_figures;
  logic [      RULES-1:0] past_judge_en;
  logic [RULES*FIG_W-1:0] past_fig_flat;
  logic                   past_applied;
  logic [      RULES-1:0] past_cfg_err;
  always_ff @(posedge clk) begin
    past_rst_n    <= rst_n;
    past_apply    <= cfg_apply;
    past_rule_en  <= cfg_rule_en;
    past_figures  <= cfg_figures;
    past_judge_en <= judge_en;
    past_fig_flat <= fig_flat;
    past_applied  <= cfg_applied;
    past_cfg_err  <= cfg_err;
  end

  wire running = rst_n && past_rst_n;

  a_apply_takes :
  assert property (@(posedge clk) running && past_apply
      |-> cfg_applied && (fig_flat == past_figures) && (judge_en == (past_rule_en & ~fig_zero))
          && (cfg_err == (past_rule_en & fig_zero)))
  else $error("dcs_config: apply did not take the configuration inputs");

  a_holds_without_apply :
  assert property (@(posedge clk) running && !past_apply
      |-> (cfg_applied == past_applied) && (fig_flat == past_fig_flat)
          && (judge_en == past_judge_en) && (cfg_err == past_cfg_err))
  else $error("dcs_config: configuration changed without an apply");

  a_reset_clears :
  assert property (@(posedge clk) rst_n && !past_rst_n
      |-> !cfg_applied && (judge_en == '0) && (cfg_err == '0) && (fig_flat == '0))
  else $error("dcs_config: configuration not cleared by reset");

  a_nothing_judged_before_apply :
  assert property (@(posedge clk) disable iff (!rst_n) !cfg_applied |-> (judge_en == '0))
  else $error("dcs_config: a rule judged before the first apply");

  a_zero_figure_not_judged :
  assert property (@(posedge clk) disable iff (!rst_n) (judge_en & fig_zero) == '0)
  else $error("dcs_config: a rule with a zero figure is judged");

  a_flag_only_zero :
  assert property (@(posedge clk) disable iff (!rst_n) (cfg_err & ~fig_zero) == '0)
  else $error("dcs_config: cfg_err on a rule with a non-zero figure");

  // Meaningful in a four-state simulator or on a netlist; Verilator is
  // two-state and cannot produce an unknown value here.
  a_known_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n) past_rst_n |-> !$isunknown(
      {judge_en, fig_flat, cfg_applied, cfg_err}
  ))
  else $error("dcs_config: unknown configuration output after reset");

  c_cfg_err :
  cover property (@(posedge clk) disable iff (!rst_n) cfg_err != '0);
  c_apply_running :
  cover property (@(posedge clk) disable iff (!rst_n) cfg_apply && cfg_applied);

endmodule

bind dcs_config dcs_config_checker #(.FIG_W(FIG_W)) u_dcs_config_checker (.*);
