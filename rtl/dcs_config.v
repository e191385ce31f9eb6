// dcs_config: the configuration registers taken on cfg_apply, the applied
// flag, the nonsensical-setting flags and the mask of rules judged.
module dcs_config #(
    parameter FIG_W = 8
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire                cfg_apply,
    input  wire [        14:0] cfg_rule_en,
    input  wire [15*FIG_W-1:0] cfg_figures,
    output wire [        14:0] judge_en,
    output wire [15*FIG_W-1:0] fig_flat,
    output wire                cfg_applied,
    output wire [        14:0] cfg_err
);

  `include "dcs_defs.vh"

  localparam [FIG_W-1:0] FIG_ZERO = {FIG_W{1'b0}};

  reg  [RULES*FIG_W-1:0] fig_reg;
  reg                    applied_reg;
  reg  [      RULES-1:0] cfg_err_reg;
  reg  [      RULES-1:0] judge_en_reg;
  // Per rule of the incoming word: enabled with a figure of 0.
  wire [      RULES-1:0] fig_zero;
  wire [      RULES-1:0] cfg_err_next;
  wire [      RULES-1:0] judge_en_next;

  genvar rule;
  generate
    for (rule = 0; rule < RULES; rule = rule + 1) begin : g_rule
      assign fig_zero[rule] = (cfg_figures[rule*FIG_W+:FIG_W] == FIG_ZERO);
    end
  endgenerate

  // A zero figure is flagged, never silently accepted, and its rule is not
  // judged. The judged mask is registered here so the compare stage sees one
  // flop per rule; it is 0 until the first apply, so nothing is judged before.
  assign cfg_err_next  = cfg_rule_en & fig_zero;
  assign judge_en_next = cfg_rule_en & ~fig_zero;

  always @(posedge clk) begin
    if (!rst_n) begin
      fig_reg      <= {RULES{FIG_ZERO}};
      applied_reg  <= 1'b0;
      cfg_err_reg  <= {RULES{1'b0}};
      judge_en_reg <= {RULES{1'b0}};
    end else if (cfg_apply) begin
      fig_reg      <= cfg_figures;
      applied_reg  <= 1'b1;
      cfg_err_reg  <= cfg_err_next;
      judge_en_reg <= judge_en_next;
    end
  end

  assign judge_en    = judge_en_reg;
  assign fig_flat    = fig_reg;
  assign cfg_applied = applied_reg;
  assign cfg_err     = cfg_err_reg;

endmodule
