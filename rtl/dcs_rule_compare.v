// dcs_rule_compare: the fifteen rules compared in parallel for the command in
// S1 (which age, whether it is witnessed, whether the figure is met), the
// violation record's bank and spacing, and the S2 pipeline registers.
module dcs_rule_compare #(
    parameter BA_W  = 4,
    parameter FIG_W = 8,
    parameter TS_W  = 16
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire [         3:0] cmd_kind,
    input  wire [    BA_W-1:0] cmd_bank,
    input  wire                cmd_any,
    input  wire                cmd_act,
    input  wire                cmd_rd,
    input  wire                cmd_wr,
    input  wire                cmd_pre,
    input  wire                cmd_pall,
    input  wire                cmd_mrw,
    input  wire [   FIG_W-1:0] bank_act_age,
    input  wire                bank_act_wit,
    input  wire [   FIG_W-1:0] bank_pre_age,
    input  wire                bank_pre_wit,
    input  wire [   FIG_W-1:0] bank_rd_age,
    input  wire                bank_rd_wit,
    input  wire [   FIG_W-1:0] bank_wr_age,
    input  wire                bank_wr_wit,
    input  wire [   FIG_W-1:0] last_act_age,
    input  wire                last_act_wit,
    input  wire [    BA_W-1:0] last_act_bank,
    input  wire [   FIG_W-1:0] rrd_age,
    input  wire                rrd_wit,
    input  wire [   FIG_W-1:0] faw_age,
    input  wire                faw_wit,
    input  wire [   FIG_W-1:0] last_col_age,
    input  wire                last_col_wit,
    input  wire [   FIG_W-1:0] last_rd_age,
    input  wire                last_rd_wit,
    input  wire [    BA_W-1:0] last_rd_bank,
    input  wire [   FIG_W-1:0] last_wr_age,
    input  wire                last_wr_wit,
    input  wire [    BA_W-1:0] last_wr_bank,
    input  wire [   FIG_W-1:0] last_ref_age,
    input  wire                last_ref_wit,
    input  wire [   FIG_W-1:0] last_mrw_age,
    input  wire                last_mrw_wit,
    input  wire [   FIG_W-1:0] xpr_age,
    input  wire                xpr_wit,
    input  wire [        14:0] judge_en,
    input  wire [15*FIG_W-1:0] fig_flat,
    input  wire [    TS_W-1:0] ts_now,
    output wire                s2_cmd,
    output wire [         3:0] s2_kind,
    output wire [    BA_W-1:0] s2_bank,
    output wire [    TS_W-1:0] s2_ts,
    output wire [        14:0] s2_observed,
    output wire [        14:0] s2_broken,
    output wire [15*FIG_W-1:0] s2_spacing_flat,
    output wire [   FIG_W-1:0] s2_low_spacing
);

  `include "dcs_defs.vh"

  localparam [FIG_W-1:0] FIG_ZERO = {FIG_W{1'b0}};
  localparam [BA_W-1:0] BANK_ZERO = {BA_W{1'b0}};
  localparam [KIND_W-1:0] KIND_ZERO = {KIND_W{1'b0}};
  localparam [TS_W-1:0] TS_ZERO = {TS_W{1'b0}};

  // Per rule: this command is one it judges, the age it uses (rule k at
  // [k*FIG_W +: FIG_W]) and that age's witnessed bit.
  wire [      RULES-1:0] rule_to;
  wire [RULES*FIG_W-1:0] rule_age;
  wire [      RULES-1:0] rule_wit;
  wire [      RULES-1:0] rule_short;
  wire [      RULES-1:0] observed;
  wire [      RULES-1:0] broken;
  reg  [      FIG_W-1:0] low_spacing;
  reg  [       BA_W-1:0] low_bank;
  // Lowest broken rule, one-hot.
  reg  [      RULES-1:0] low_rule;

  reg                    s2_cmd_reg;
  reg  [     KIND_W-1:0] s2_kind_reg;
  reg  [       BA_W-1:0] s2_bank_reg;
  reg  [       TS_W-1:0] s2_ts_reg;
  reg  [      RULES-1:0] s2_observed_reg;
  reg  [      RULES-1:0] s2_broken_reg;
  reg  [RULES*FIG_W-1:0] s2_spacing_reg;
  reg  [      FIG_W-1:0] s2_low_spacing_reg;

  assign rule_to[RULE_RCD] = cmd_rd || cmd_wr;
  assign rule_to[RULE_RP] = cmd_act;
  assign rule_to[RULE_RAS] = cmd_pre || cmd_pall;
  assign rule_to[RULE_RC] = cmd_act;
  assign rule_to[RULE_RRD] = cmd_act;
  assign rule_to[RULE_FAW] = cmd_act;
  assign rule_to[RULE_CCD] = cmd_rd || cmd_wr;
  assign rule_to[RULE_RTW] = cmd_wr;
  assign rule_to[RULE_WTR] = cmd_rd;
  assign rule_to[RULE_WR] = cmd_pre || cmd_pall;
  assign rule_to[RULE_RTP] = cmd_pre || cmd_pall;
  assign rule_to[RULE_RFC] = cmd_any;
  assign rule_to[RULE_MRD] = cmd_mrw;
  assign rule_to[RULE_MOD] = cmd_any && !cmd_mrw;
  assign rule_to[RULE_XPR] = cmd_any;

  // PRECHARGE-ALL is a precharge of every bank; the nearest ACTIVATE, WRITE
  // or READ to any bank gives the smallest spacing of them all.
  assign rule_age[RULE_RCD*FIG_W+:FIG_W] = bank_act_age;
  assign rule_age[RULE_RP*FIG_W+:FIG_W] = bank_pre_age;
  assign rule_age[RULE_RAS*FIG_W+:FIG_W] = cmd_pall ? last_act_age : bank_act_age;
  assign rule_age[RULE_RC*FIG_W+:FIG_W] = bank_act_age;
  assign rule_age[RULE_RRD*FIG_W+:FIG_W] = rrd_age;
  assign rule_age[RULE_FAW*FIG_W+:FIG_W] = faw_age;
  assign rule_age[RULE_CCD*FIG_W+:FIG_W] = last_col_age;
  assign rule_age[RULE_RTW*FIG_W+:FIG_W] = last_rd_age;
  assign rule_age[RULE_WTR*FIG_W+:FIG_W] = last_wr_age;
  assign rule_age[RULE_WR*FIG_W+:FIG_W] = cmd_pall ? last_wr_age : bank_wr_age;
  assign rule_age[RULE_RTP*FIG_W+:FIG_W] = cmd_pall ? last_rd_age : bank_rd_age;
  assign rule_age[RULE_RFC*FIG_W+:FIG_W] = last_ref_age;
  assign rule_age[RULE_MRD*FIG_W+:FIG_W] = last_mrw_age;
  assign rule_age[RULE_MOD*FIG_W+:FIG_W] = last_mrw_age;
  assign rule_age[RULE_XPR*FIG_W+:FIG_W] = xpr_age;

  assign rule_wit[RULE_RCD] = bank_act_wit;
  assign rule_wit[RULE_RP] = bank_pre_wit;
  assign rule_wit[RULE_RAS] = cmd_pall ? last_act_wit : bank_act_wit;
  assign rule_wit[RULE_RC] = bank_act_wit;
  assign rule_wit[RULE_RRD] = rrd_wit;
  assign rule_wit[RULE_FAW] = faw_wit;
  assign rule_wit[RULE_CCD] = last_col_wit;
  assign rule_wit[RULE_RTW] = last_rd_wit;
  assign rule_wit[RULE_WTR] = last_wr_wit;
  assign rule_wit[RULE_WR] = cmd_pall ? last_wr_wit : bank_wr_wit;
  assign rule_wit[RULE_RTP] = cmd_pall ? last_rd_wit : bank_rd_wit;
  assign rule_wit[RULE_RFC] = last_ref_wit;
  assign rule_wit[RULE_MRD] = last_mrw_wit;
  assign rule_wit[RULE_MOD] = last_mrw_wit;
  assign rule_wit[RULE_XPR] = xpr_wit;

  // Every compare in parallel; an unwitnessed age is only a lower bound, so
  // it is never judged.
  genvar rule;
  generate
    for (rule = 0; rule < RULES; rule = rule + 1) begin : g_rule
      assign rule_short[rule] = (rule_age[rule*FIG_W+:FIG_W] < fig_flat[rule*FIG_W+:FIG_W]);
    end
  endgenerate

  assign observed = rule_to & rule_wit;
  assign broken   = observed & judge_en & rule_short;

  integer idx;
  always @* begin
    low_rule = {RULES{1'b0}};
    for (idx = RULES - 1; idx >= 0; idx = idx - 1) begin
      if (broken[idx]) begin
        low_rule = {RULES{1'b0}};
        low_rule[idx] = 1'b1;
      end
    end
  end

  always @* begin
    low_spacing = FIG_ZERO;
    for (idx = 0; idx < RULES; idx = idx + 1) begin
      if (low_rule[idx]) begin
        low_spacing = rule_age[idx*FIG_W+:FIG_W];
      end
    end
  end

  // A PRECHARGE-ALL names the bank whose history it broke.
  always @* begin
    low_bank = cmd_bank;
    if (cmd_pall) begin
      if (low_rule[RULE_RAS]) begin
        low_bank = last_act_bank;
      end else if (low_rule[RULE_WR]) begin
        low_bank = last_wr_bank;
      end else if (low_rule[RULE_RTP]) begin
        low_bank = last_rd_bank;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      s2_cmd_reg         <= 1'b0;
      s2_kind_reg        <= KIND_ZERO;
      s2_bank_reg        <= BANK_ZERO;
      s2_ts_reg          <= TS_ZERO;
      s2_observed_reg    <= {RULES{1'b0}};
      s2_broken_reg      <= {RULES{1'b0}};
      s2_spacing_reg     <= {RULES{FIG_ZERO}};
      s2_low_spacing_reg <= FIG_ZERO;
    end else begin
      s2_cmd_reg         <= cmd_any;
      s2_kind_reg        <= cmd_kind;
      s2_bank_reg        <= low_bank;
      s2_ts_reg          <= ts_now;
      s2_observed_reg    <= observed;
      s2_broken_reg      <= broken;
      s2_spacing_reg     <= rule_age;
      s2_low_spacing_reg <= low_spacing;
    end
  end

  assign s2_cmd          = s2_cmd_reg;
  assign s2_kind         = s2_kind_reg;
  assign s2_bank         = s2_bank_reg;
  assign s2_ts           = s2_ts_reg;
  assign s2_observed     = s2_observed_reg;
  assign s2_broken       = s2_broken_reg;
  assign s2_spacing_flat = s2_spacing_reg;
  assign s2_low_spacing  = s2_low_spacing_reg;

endmodule
