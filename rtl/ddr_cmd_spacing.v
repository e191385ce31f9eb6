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

endmodule
