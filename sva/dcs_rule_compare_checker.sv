// dcs_rule_compare_checker: bound assertions on the compare stage. A rule is
// reported broken only for a command it judges, when it is enabled and its
// history witnessed, and only when the spacing is short; the S2 registers
// hold exactly what S1 decided; the record names the lowest broken rule.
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
    input logic [        14:0] rule_to,
    input logic [15*FIG_W-1:0] rule_age,
    input logic [        14:0] rule_wit,
    input logic [        14:0] judge_en,
    input logic [15*FIG_W-1:0] fig_flat,
    input logic [    TS_W-1:0] ts_now,
    input logic [    BA_W-1:0] last_act_bank,
    input logic [    BA_W-1:0] last_rd_bank,
    input logic [    BA_W-1:0] last_wr_bank,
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

  // Short against the figure, rule by rule.
  logic [RULES-1:0] short_now;
  always_comb begin
    for (int rule = 0; rule < RULES; rule++) begin
      short_now[rule] = rule_age[rule*FIG_W+:FIG_W] < fig_flat[rule*FIG_W+:FIG_W];
    end
  end

  // Expected record: lowest broken rule, its spacing and bank.
  logic [RULES-1:0] broken_now;
  logic [FIG_W-1:0] low_spacing_expect;
  logic [ BA_W-1:0] bank_expect;
  always_comb begin
    broken_now         = to_expect & rule_wit & judge_en & short_now;
    low_spacing_expect = '0;
    bank_expect        = cmd_bank;
    for (int rule = RULES - 1; rule >= 0; rule--) begin
      if (broken_now[rule]) begin
        low_spacing_expect = rule_age[rule*FIG_W+:FIG_W];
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
    past_observed    <= to_expect & rule_wit;
    past_broken      <= broken_now;
    past_judge_en    <= judge_en;
    past_age         <= rule_age;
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
          && (s2_observed == past_observed) && (s2_broken == past_broken)
          && (s2_spacing_flat == past_age))
  else $error("dcs_rule_compare: S2 registers differ from the S1 decision");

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
