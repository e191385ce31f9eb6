// dcs_rule_compare_checker: bound assertions on the compare stage. Every
// rule's age and witnessed bit are rebuilt from the unit's inputs; a rule is
// broken exactly for a command it judges, enabled, witnessed and short; the S2
// registers hold that decision; the record names the lowest broken rule.
module dcs_rule_compare_checker #(
    parameter int BA_W  = 4,
    parameter int FIG_W = 8,
    parameter int TS_W  = 16
) (
    input logic                clk,
    input logic                rst_n,
    input logic [         3:0] cmd_kind,
    input logic [    BA_W-1:0] cmd_bank,
    input logic                cmd_any,
    input logic                cmd_act,
    input logic                cmd_rd,
    input logic                cmd_wr,
    input logic                cmd_pre,
    input logic                cmd_pall,
    input logic                cmd_mrw,
    input logic [   FIG_W-1:0] bank_act_age,
    input logic                bank_act_wit,
    input logic [   FIG_W-1:0] bank_pre_age,
    input logic                bank_pre_wit,
    input logic [   FIG_W-1:0] bank_rd_age,
    input logic                bank_rd_wit,
    input logic [   FIG_W-1:0] bank_wr_age,
    input logic                bank_wr_wit,
    input logic [   FIG_W-1:0] last_act_age,
    input logic                last_act_wit,
    input logic [    BA_W-1:0] last_act_bank,
    input logic [   FIG_W-1:0] rrd_age,
    input logic                rrd_wit,
    input logic [   FIG_W-1:0] faw_age,
    input logic                faw_wit,
    input logic [   FIG_W-1:0] last_col_age,
    input logic                last_col_wit,
    input logic [   FIG_W-1:0] last_rd_age,
    input logic                last_rd_wit,
    input logic [    BA_W-1:0] last_rd_bank,
    input logic [   FIG_W-1:0] last_wr_age,
    input logic                last_wr_wit,
    input logic [    BA_W-1:0] last_wr_bank,
    input logic [   FIG_W-1:0] last_ref_age,
    input logic                last_ref_wit,
    input logic [   FIG_W-1:0] last_mrw_age,
    input logic                last_mrw_wit,
    input logic [   FIG_W-1:0] xpr_age,
    input logic                xpr_wit,
    input logic [        14:0] judge_en,
    input logic [15*FIG_W-1:0] fig_flat,
    input logic [    TS_W-1:0] ts_now,
    input logic [        14:0] rule_to,
    input logic                s2_cmd,
    input logic [         3:0] s2_kind,
    input logic [    BA_W-1:0] s2_bank,
    input logic [    TS_W-1:0] s2_ts,
    input logic [        14:0] s2_observed,
    input logic [        14:0] s2_broken,
    input logic [15*FIG_W-1:0] s2_spacing_flat,
    input logic [   FIG_W-1:0] s2_low_spacing
);

  `include "dcs_defs.vh"

  // The "to" set of every rule, rebuilt here from the specification's table.
  logic [RULES-1:0] to_expect;
  always_comb begin
    to_expect           = '0;
    to_expect[RULE_RCD] = cmd_rd || cmd_wr;
    to_expect[RULE_RP]  = cmd_act;
    to_expect[RULE_RAS] = cmd_pre || cmd_pall;
    to_expect[RULE_RC]  = cmd_act;
    to_expect[RULE_RRD] = cmd_act;
    to_expect[RULE_FAW] = cmd_act;
    to_expect[RULE_CCD] = cmd_rd || cmd_wr;
    to_expect[RULE_RTW] = cmd_wr;
    to_expect[RULE_WTR] = cmd_rd;
    to_expect[RULE_WR]  = cmd_pre || cmd_pall;
    to_expect[RULE_RTP] = cmd_pre || cmd_pall;
    to_expect[RULE_RFC] = cmd_any;
    to_expect[RULE_MRD] = cmd_mrw;
    to_expect[RULE_MOD] = cmd_any && !cmd_mrw;
    to_expect[RULE_XPR] = cmd_any;
  end

  // Each rule's age and witnessed bit, rebuilt from the unit's inputs by the
  // specification's table: PRECHARGE_ALL takes the last ACTIVATE, WRITE or
  // READ to any bank, every other command its own bank's or the global age.
  logic [RULES*FIG_W-1:0] age_expect;
  logic [      RULES-1:0] wit_expect;
  always_comb begin
    age_expect[RULE_RCD*FIG_W+:FIG_W] = bank_act_age;
    wit_expect[RULE_RCD]              = bank_act_wit;
    age_expect[RULE_RP*FIG_W+:FIG_W]  = bank_pre_age;
    wit_expect[RULE_RP]               = bank_pre_wit;
    age_expect[RULE_RC*FIG_W+:FIG_W]  = bank_act_age;
    wit_expect[RULE_RC]               = bank_act_wit;
    age_expect[RULE_RRD*FIG_W+:FIG_W] = rrd_age;
    wit_expect[RULE_RRD]              = rrd_wit;
    age_expect[RULE_FAW*FIG_W+:FIG_W] = faw_age;
    wit_expect[RULE_FAW]              = faw_wit;
    age_expect[RULE_CCD*FIG_W+:FIG_W] = last_col_age;
    wit_expect[RULE_CCD]              = last_col_wit;
    age_expect[RULE_RTW*FIG_W+:FIG_W] = last_rd_age;
    wit_expect[RULE_RTW]              = last_rd_wit;
    age_expect[RULE_WTR*FIG_W+:FIG_W] = last_wr_age;
    wit_expect[RULE_WTR]              = last_wr_wit;
    age_expect[RULE_RFC*FIG_W+:FIG_W] = last_ref_age;
    wit_expect[RULE_RFC]              = last_ref_wit;
    age_expect[RULE_MRD*FIG_W+:FIG_W] = last_mrw_age;
    wit_expect[RULE_MRD]              = last_mrw_wit;
    age_expect[RULE_MOD*FIG_W+:FIG_W] = last_mrw_age;
    wit_expect[RULE_MOD]              = last_mrw_wit;
    age_expect[RULE_XPR*FIG_W+:FIG_W] = xpr_age;
    wit_expect[RULE_XPR]              = xpr_wit;
    if (cmd_pall) begin
      age_expect[RULE_RAS*FIG_W+:FIG_W] = last_act_age;
      wit_expect[RULE_RAS]              = last_act_wit;
      age_expect[RULE_WR*FIG_W+:FIG_W]  = last_wr_age;
      wit_expect[RULE_WR]               = last_wr_wit;
      age_expect[RULE_RTP*FIG_W+:FIG_W] = last_rd_age;
      wit_expect[RULE_RTP]              = last_rd_wit;
    end else begin
      age_expect[RULE_RAS*FIG_W+:FIG_W] = bank_act_age;
      wit_expect[RULE_RAS]              = bank_act_wit;
      age_expect[RULE_WR*FIG_W+:FIG_W]  = bank_wr_age;
      wit_expect[RULE_WR]               = bank_wr_wit;
      age_expect[RULE_RTP*FIG_W+:FIG_W] = bank_rd_age;
      wit_expect[RULE_RTP]              = bank_rd_wit;
    end
  end

  // Short against the figure, rule by rule.
  logic [RULES-1:0] short_now;
  always_comb begin
    for (int rule = 0; rule < RULES; rule++) begin
      short_now[rule] = age_expect[rule*FIG_W+:FIG_W] < fig_flat[rule*FIG_W+:FIG_W];
    end
  end

  // Expected record: lowest broken rule, its spacing and bank.
  logic [RULES-1:0] broken_now;
  logic [FIG_W-1:0] low_spacing_expect;
  logic [ BA_W-1:0] bank_expect;
  always_comb begin
    broken_now         = to_expect & wit_expect & judge_en & short_now;
    low_spacing_expect = '0;
    bank_expect        = cmd_bank;
    for (int rule = RULES - 1; rule >= 0; rule--) begin
      if (broken_now[rule]) begin
        low_spacing_expect = age_expect[rule*FIG_W+:FIG_W];
        bank_expect = !cmd_pall ? cmd_bank
            : (rule == RULE_RAS) ? last_act_bank
            : (rule == RULE_WR) ? last_wr_bank
            : (rule == RULE_RTP) ? last_rd_bank : cmd_bank;
      end
    end
  end

  logic                   past_rst_n;
  logic                   past_cmd_any;
  logic [            3:0] past_kind;
  logic [       TS_W-1:0] past_ts;
  logic [      RULES-1:0] past_observed;
  logic [      RULES-1:0] past_broken;
  logic [      RULES-1:0] past_judge_en;
  logic [RULES*FIG_W-1:0] past_age;
  logic [RULES*FIG_W-1:0] past_fig;
  logic [      FIG_W-1:0] past_low_spacing;
  logic [       BA_W-1:0] past_bank;
  always_ff @(posedge clk) begin
    past_rst_n       <= rst_n;
    past_cmd_any     <= cmd_any;
    past_kind        <= cmd_kind;
    past_ts          <= ts_now;
    past_observed    <= to_expect & wit_expect;
    past_broken      <= broken_now;
    past_judge_en    <= judge_en;
    past_age         <= age_expect;
    past_fig         <= fig_flat;
    past_low_spacing <= low_spacing_expect;
    past_bank        <= bank_expect;
  end

  wire running = rst_n && past_rst_n;

  a_to_set :
  assert property (@(posedge clk) disable iff (!rst_n) rule_to == to_expect)
  else $error("dcs_rule_compare: rules judging kind %0d are %b", cmd_kind, rule_to);

  a_s2_takes_s1 :
  assert property (@(posedge clk) running
      |-> (s2_cmd == past_cmd_any) && (s2_kind == past_kind) && (s2_ts == past_ts)
          && (s2_observed == past_observed) && (s2_broken == past_broken))
  else $error("dcs_rule_compare: S2 registers differ from the S1 decision");

  // The spacing of every observed rule is its rebuilt age; the others carry
  // nothing the status or the record uses.
  logic [RULES*FIG_W-1:0] observed_mask;
  always_comb begin
    for (int rule = 0; rule < RULES; rule++) begin
      observed_mask[rule*FIG_W+:FIG_W] = {FIG_W{past_observed[rule]}};
    end
  end

  a_spacing_is_age :
  assert property (@(posedge clk) running
      |-> (s2_spacing_flat & observed_mask) == (past_age & observed_mask))
  else $error("dcs_rule_compare: an observed spacing is not the age the rule takes");

  a_broken_only_enabled_witnessed :
  assert property (@(posedge clk) running |-> ((s2_broken & ~(s2_observed & past_judge_en)) == '0))
  else $error("dcs_rule_compare: rule broken while not enabled or not witnessed: %b", s2_broken);

  for (genvar rule = 0; rule < RULES; rule++) begin : g_rule
    a_broken_is_short :
    assert property (@(posedge clk) running && s2_broken[rule]
        |-> s2_spacing_flat[rule*FIG_W+:FIG_W] < past_fig[rule*FIG_W+:FIG_W])
    else $error("dcs_rule_compare: rule %0d broken at or above its figure", rule);
  end

  a_record_fields :
  assert property (@(posedge clk) running && (s2_broken != '0)
      |-> (s2_low_spacing == past_low_spacing) && (s2_bank == past_bank))
  else
    $error(
        "dcs_rule_compare: record bank %0d spacing %0d, expected %0d %0d",
        s2_bank,
        s2_low_spacing,
        past_bank,
        past_low_spacing
    );

  a_broken_needs_command :
  assert property (@(posedge clk) disable iff (!rst_n) (s2_broken != '0) |-> s2_cmd)
  else $error("dcs_rule_compare: a rule broken without a command");

  a_reset_clears :
  assert property (@(posedge clk) rst_n && !past_rst_n
      |-> !s2_cmd && (s2_observed == '0) && (s2_broken == '0))
  else $error("dcs_rule_compare: S2 registers not empty after reset");

  // Meaningful in a four-state simulator or on a netlist; Verilator is
  // two-state and cannot produce an unknown value here.
  a_known_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n) past_rst_n |-> !$isunknown(
      {s2_cmd, s2_kind, s2_bank, s2_observed, s2_broken, s2_low_spacing}
  ))
  else $error("dcs_rule_compare: unknown S2 control after reset");

  // One cover per rule, outside a generate loop so each is its own point.
  c_broken_rcd :
  cover property (@(posedge clk) disable iff (!rst_n) s2_broken[RULE_RCD]);
  c_broken_rp :
  cover property (@(posedge clk) disable iff (!rst_n) s2_broken[RULE_RP]);
  c_broken_ras :
  cover property (@(posedge clk) disable iff (!rst_n) s2_broken[RULE_RAS]);
  c_broken_rc :
  cover property (@(posedge clk) disable iff (!rst_n) s2_broken[RULE_RC]);
  c_broken_rrd :
  cover property (@(posedge clk) disable iff (!rst_n) s2_broken[RULE_RRD]);
  c_broken_faw :
  cover property (@(posedge clk) disable iff (!rst_n) s2_broken[RULE_FAW]);
  c_broken_ccd :
  cover property (@(posedge clk) disable iff (!rst_n) s2_broken[RULE_CCD]);
  c_broken_rtw :
  cover property (@(posedge clk) disable iff (!rst_n) s2_broken[RULE_RTW]);
  c_broken_wtr :
  cover property (@(posedge clk) disable iff (!rst_n) s2_broken[RULE_WTR]);
  c_broken_wr :
  cover property (@(posedge clk) disable iff (!rst_n) s2_broken[RULE_WR]);
  c_broken_rtp :
  cover property (@(posedge clk) disable iff (!rst_n) s2_broken[RULE_RTP]);
  c_broken_rfc :
  cover property (@(posedge clk) disable iff (!rst_n) s2_broken[RULE_RFC]);
  c_broken_mrd :
  cover property (@(posedge clk) disable iff (!rst_n) s2_broken[RULE_MRD]);
  c_broken_mod :
  cover property (@(posedge clk) disable iff (!rst_n) s2_broken[RULE_MOD]);
  c_broken_xpr :
  cover property (@(posedge clk) disable iff (!rst_n) s2_broken[RULE_XPR]);
  c_several_rules :
  cover property (@(posedge clk) disable iff (!rst_n) !$onehot0(s2_broken));

endmodule

bind dcs_rule_compare dcs_rule_compare_checker #(
    .BA_W (BA_W),
    .FIG_W(FIG_W),
    .TS_W (TS_W)
) u_dcs_rule_compare_checker (.*);
