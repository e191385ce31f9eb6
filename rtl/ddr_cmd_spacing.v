// ddr_cmd_spacing: passive command-spacing checker. Judges the spacing between
// commands on the DDR command pins against fifteen configured figures and
// reports every violation on a stream, with per-rule status.
// This level only instantiates and wires the units; it holds no logic.
module ddr_cmd_spacing #(
    parameter BANKS      = 16,
    parameter ROW_W      = 16,
    parameter TS_W       = 16,
    parameter CNT_W      = 16,
    parameter FIG_W      = 8,
    parameter VIOL_DEPTH = 4
) (
    input  wire                            clk,
    input  wire                            rst_n,
    // Observed controller command pins.
    input  wire                            s_ddr_reset_n,
    input  wire                            s_ddr_cs_n,
    input  wire                            s_ddr_ras_n,
    input  wire                            s_ddr_cas_n,
    input  wire                            s_ddr_we_n,
    input  wire [       $clog2(BANKS)-1:0] s_ddr_ba,
    input  wire [               ROW_W-1:0] s_ddr_addr,
    // Quasi-static configuration, taken on cfg_apply.
    input  wire                            cfg_apply,
    input  wire [                    14:0] cfg_rule_en,
    input  wire [            15*FIG_W-1:0] cfg_figures,
    input  wire                            clear_sticky,
    // Violation stream, valid/ready.
    output wire                            m_viol_valid,
    input  wire                            m_viol_ready,
    output wire [                    14:0] m_viol_rules,
    output wire [                     3:0] m_viol_kind,
    output wire [       $clog2(BANKS)-1:0] m_viol_bank,
    output wire [               FIG_W-1:0] m_viol_spacing,
    output wire [                TS_W-1:0] m_viol_ts,
    output wire [$clog2(VIOL_DEPTH+1)-1:0] viol_occupancy,
    // Status.
    output wire [                    15:0] err_pulse,
    output wire [                    15:0] err_sticky,
    output wire [            16*CNT_W-1:0] err_count,
    output wire [               CNT_W-1:0] cmd_count,
    output wire                            first_err_valid,
    output wire [                     3:0] first_err_class,
    output wire [       $clog2(BANKS)-1:0] first_err_bank,
    output wire [               FIG_W-1:0] first_err_spacing,
    output wire [                TS_W-1:0] first_err_ts,
    output wire [            15*FIG_W-1:0] min_spacing,
    output wire                            cfg_applied,
    output wire [                    14:0] cfg_err
);

  `include "dcs_defs.vh"

  localparam BA_W = $clog2(BANKS);
  localparam OCC_W = $clog2(VIOL_DEPTH + 1);

  // Decoded command (S1).
  wire                   dev_reset;
  wire [     KIND_W-1:0] cmd_kind;
  wire [       BA_W-1:0] cmd_bank;
  wire                   cmd_any;
  wire                   cmd_act;
  wire                   cmd_rd;
  wire                   cmd_wr;
  wire                   cmd_pre;
  wire                   cmd_pall;
  wire                   cmd_ref;
  wire                   cmd_mrw;

  // Ages of the command's bank.
  wire [      FIG_W-1:0] bank_act_age;
  wire                   bank_act_wit;
  wire [      FIG_W-1:0] bank_pre_age;
  wire                   bank_pre_wit;
  wire [      FIG_W-1:0] bank_rd_age;
  wire                   bank_rd_wit;
  wire [      FIG_W-1:0] bank_wr_age;
  wire                   bank_wr_wit;

  // Global ages.
  wire [      FIG_W-1:0] last_act_age;
  wire                   last_act_wit;
  wire [       BA_W-1:0] last_act_bank;
  wire [      FIG_W-1:0] rrd_age;
  wire                   rrd_wit;
  wire [      FIG_W-1:0] faw_age;
  wire                   faw_wit;
  wire [      FIG_W-1:0] last_col_age;
  wire                   last_col_wit;
  wire [      FIG_W-1:0] last_rd_age;
  wire                   last_rd_wit;
  wire [       BA_W-1:0] last_rd_bank;
  wire [      FIG_W-1:0] last_wr_age;
  wire                   last_wr_wit;
  wire [       BA_W-1:0] last_wr_bank;
  wire [      FIG_W-1:0] last_ref_age;
  wire                   last_ref_wit;
  wire [      FIG_W-1:0] last_mrw_age;
  wire                   last_mrw_wit;
  wire [      FIG_W-1:0] xpr_age;
  wire                   xpr_wit;

  // Configuration.
  wire [      RULES-1:0] judge_en;
  wire [RULES*FIG_W-1:0] fig_flat;

  // S2 registers of the compare stage.
  wire                   s2_cmd;
  wire [     KIND_W-1:0] s2_kind;
  wire [       BA_W-1:0] s2_bank;
  wire [       TS_W-1:0] s2_ts;
  wire [      RULES-1:0] s2_observed;
  wire [      RULES-1:0] s2_broken;
  wire [RULES*FIG_W-1:0] s2_spacing_flat;
  wire [      FIG_W-1:0] s2_low_spacing;

  wire                   overflow_evt;
  wire [       TS_W-1:0] ts_now;

  dcs_cmd_in #(
      .BA_W (BA_W),
      .ROW_W(ROW_W)
  ) u_cmd_in (
      .clk          (clk),
      .s_ddr_reset_n(s_ddr_reset_n),
      .s_ddr_cs_n   (s_ddr_cs_n),
      .s_ddr_ras_n  (s_ddr_ras_n),
      .s_ddr_cas_n  (s_ddr_cas_n),
      .s_ddr_we_n   (s_ddr_we_n),
      .s_ddr_ba     (s_ddr_ba),
      .s_ddr_addr   (s_ddr_addr),
      .dev_reset    (dev_reset),
      .cmd_kind     (cmd_kind),
      .cmd_bank     (cmd_bank),
      .cmd_any      (cmd_any),
      .cmd_act      (cmd_act),
      .cmd_rd       (cmd_rd),
      .cmd_wr       (cmd_wr),
      .cmd_pre      (cmd_pre),
      .cmd_pall     (cmd_pall),
      .cmd_ref      (cmd_ref),
      .cmd_mrw      (cmd_mrw)
  );

  dcs_bank_ages #(
      .BANKS(BANKS),
      .BA_W (BA_W),
      .FIG_W(FIG_W)
  ) u_bank_ages (
      .clk         (clk),
      .rst_n       (rst_n),
      .dev_reset   (dev_reset),
      .cmd_bank    (cmd_bank),
      .cmd_act     (cmd_act),
      .cmd_rd      (cmd_rd),
      .cmd_wr      (cmd_wr),
      .cmd_pre     (cmd_pre),
      .cmd_pall    (cmd_pall),
      .bank_act_age(bank_act_age),
      .bank_act_wit(bank_act_wit),
      .bank_pre_age(bank_pre_age),
      .bank_pre_wit(bank_pre_wit),
      .bank_rd_age (bank_rd_age),
      .bank_rd_wit (bank_rd_wit),
      .bank_wr_age (bank_wr_age),
      .bank_wr_wit (bank_wr_wit)
  );

  dcs_global_ages #(
      .BA_W (BA_W),
      .FIG_W(FIG_W)
  ) u_global_ages (
      .clk          (clk),
      .rst_n        (rst_n),
      .dev_reset    (dev_reset),
      .cmd_bank     (cmd_bank),
      .cmd_act      (cmd_act),
      .cmd_rd       (cmd_rd),
      .cmd_wr       (cmd_wr),
      .cmd_ref      (cmd_ref),
      .cmd_mrw      (cmd_mrw),
      .last_act_age (last_act_age),
      .last_act_wit (last_act_wit),
      .last_act_bank(last_act_bank),
      .rrd_age      (rrd_age),
      .rrd_wit      (rrd_wit),
      .faw_age      (faw_age),
      .faw_wit      (faw_wit),
      .last_col_age (last_col_age),
      .last_col_wit (last_col_wit),
      .last_rd_age  (last_rd_age),
      .last_rd_wit  (last_rd_wit),
      .last_rd_bank (last_rd_bank),
      .last_wr_age  (last_wr_age),
      .last_wr_wit  (last_wr_wit),
      .last_wr_bank (last_wr_bank),
      .last_ref_age (last_ref_age),
      .last_ref_wit (last_ref_wit),
      .last_mrw_age (last_mrw_age),
      .last_mrw_wit (last_mrw_wit),
      .xpr_age      (xpr_age),
      .xpr_wit      (xpr_wit)
  );

  dcs_config #(
      .FIG_W(FIG_W)
  ) u_config (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg_apply  (cfg_apply),
      .cfg_rule_en(cfg_rule_en),
      .cfg_figures(cfg_figures),
      .judge_en   (judge_en),
      .fig_flat   (fig_flat),
      .cfg_applied(cfg_applied),
      .cfg_err    (cfg_err)
  );

  dcs_rule_compare #(
      .BA_W (BA_W),
      .FIG_W(FIG_W),
      .TS_W (TS_W)
  ) u_rule_compare (
      .clk            (clk),
      .rst_n          (rst_n),
      .cmd_kind       (cmd_kind),
      .cmd_bank       (cmd_bank),
      .cmd_any        (cmd_any),
      .cmd_act        (cmd_act),
      .cmd_rd         (cmd_rd),
      .cmd_wr         (cmd_wr),
      .cmd_pre        (cmd_pre),
      .cmd_pall       (cmd_pall),
      .cmd_mrw        (cmd_mrw),
      .bank_act_age   (bank_act_age),
      .bank_act_wit   (bank_act_wit),
      .bank_pre_age   (bank_pre_age),
      .bank_pre_wit   (bank_pre_wit),
      .bank_rd_age    (bank_rd_age),
      .bank_rd_wit    (bank_rd_wit),
      .bank_wr_age    (bank_wr_age),
      .bank_wr_wit    (bank_wr_wit),
      .last_act_age   (last_act_age),
      .last_act_wit   (last_act_wit),
      .last_act_bank  (last_act_bank),
      .rrd_age        (rrd_age),
      .rrd_wit        (rrd_wit),
      .faw_age        (faw_age),
      .faw_wit        (faw_wit),
      .last_col_age   (last_col_age),
      .last_col_wit   (last_col_wit),
      .last_rd_age    (last_rd_age),
      .last_rd_wit    (last_rd_wit),
      .last_rd_bank   (last_rd_bank),
      .last_wr_age    (last_wr_age),
      .last_wr_wit    (last_wr_wit),
      .last_wr_bank   (last_wr_bank),
      .last_ref_age   (last_ref_age),
      .last_ref_wit   (last_ref_wit),
      .last_mrw_age   (last_mrw_age),
      .last_mrw_wit   (last_mrw_wit),
      .xpr_age        (xpr_age),
      .xpr_wit        (xpr_wit),
      .judge_en       (judge_en),
      .fig_flat       (fig_flat),
      .ts_now         (ts_now),
      .s2_cmd         (s2_cmd),
      .s2_kind        (s2_kind),
      .s2_bank        (s2_bank),
      .s2_ts          (s2_ts),
      .s2_observed    (s2_observed),
      .s2_broken      (s2_broken),
      .s2_spacing_flat(s2_spacing_flat),
      .s2_low_spacing (s2_low_spacing)
  );

  dcs_viol_fifo #(
      .VIOL_DEPTH(VIOL_DEPTH),
      .BA_W      (BA_W),
      .FIG_W     (FIG_W),
      .TS_W      (TS_W),
      .OCC_W     (OCC_W)
  ) u_viol_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .s2_broken     (s2_broken),
      .s2_kind       (s2_kind),
      .s2_bank       (s2_bank),
      .s2_low_spacing(s2_low_spacing),
      .s2_ts         (s2_ts),
      .m_viol_valid  (m_viol_valid),
      .m_viol_ready  (m_viol_ready),
      .m_viol_rules  (m_viol_rules),
      .m_viol_kind   (m_viol_kind),
      .m_viol_bank   (m_viol_bank),
      .m_viol_spacing(m_viol_spacing),
      .m_viol_ts     (m_viol_ts),
      .viol_occupancy(viol_occupancy),
      .overflow_evt  (overflow_evt)
  );

  dcs_status #(
      .BA_W (BA_W),
      .FIG_W(FIG_W),
      .TS_W (TS_W),
      .CNT_W(CNT_W)
  ) u_status (
      .clk              (clk),
      .rst_n            (rst_n),
      .clear_sticky     (clear_sticky),
      .s2_cmd           (s2_cmd),
      .s2_bank          (s2_bank),
      .s2_ts            (s2_ts),
      .s2_observed      (s2_observed),
      .s2_broken        (s2_broken),
      .s2_spacing_flat  (s2_spacing_flat),
      .s2_low_spacing   (s2_low_spacing),
      .overflow_evt     (overflow_evt),
      .ts_now           (ts_now),
      .err_pulse        (err_pulse),
      .err_sticky       (err_sticky),
      .err_count        (err_count),
      .cmd_count        (cmd_count),
      .first_err_valid  (first_err_valid),
      .first_err_class  (first_err_class),
      .first_err_bank   (first_err_bank),
      .first_err_spacing(first_err_spacing),
      .first_err_ts     (first_err_ts),
      .min_spacing      (min_spacing)
  );

endmodule
