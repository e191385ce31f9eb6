// Pin interface between the top-level bench and ddr_cmd_spacing: every input
// the bench drives and every output the scoreboard checks.
// The clock is only passed through: the bench waits on it via the virtual interface.
/* verilator lint_off UNUSEDSIGNAL */
interface dcs_tb_if #(
    parameter int BANKS      = 16,
    parameter int ROW_W      = 16,
    parameter int TS_W       = 16,
    parameter int CNT_W      = 16,
    parameter int FIG_W      = 8,
    parameter int VIOL_DEPTH = 4
) (
    input logic clk
);
  /* verilator lint_on UNUSEDSIGNAL */
  localparam int BA_W = $clog2(BANKS);
  localparam int OCC_W = $clog2(VIOL_DEPTH + 1);

  // The bench reads and drives these through a virtual interface, which lint
  // does not follow.
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off UNDRIVEN */
  logic                rst_n;
  logic                s_ddr_reset_n;
  logic                s_ddr_cs_n;
  logic                s_ddr_ras_n;
  logic                s_ddr_cas_n;
  logic                s_ddr_we_n;
  logic [    BA_W-1:0] s_ddr_ba;
  logic [   ROW_W-1:0] s_ddr_addr;
  logic                cfg_apply;
  logic [        14:0] cfg_rule_en;
  logic [15*FIG_W-1:0] cfg_figures;
  logic                clear_sticky;
  logic                m_viol_valid;
  logic                m_viol_ready;
  logic [        14:0] m_viol_rules;
  logic [         3:0] m_viol_kind;
  logic [    BA_W-1:0] m_viol_bank;
  logic [   FIG_W-1:0] m_viol_spacing;
  logic [    TS_W-1:0] m_viol_ts;
  logic [   OCC_W-1:0] viol_occupancy;
  logic [        15:0] err_pulse;
  logic [        15:0] err_sticky;
  logic [16*CNT_W-1:0] err_count;
  logic [   CNT_W-1:0] cmd_count;
  logic                first_err_valid;
  logic [         3:0] first_err_class;
  logic [    BA_W-1:0] first_err_bank;
  logic [   FIG_W-1:0] first_err_spacing;
  logic [    TS_W-1:0] first_err_ts;
  logic [15*FIG_W-1:0] min_spacing;
  logic                cfg_applied;
  logic [        14:0] cfg_err;
  /* verilator lint_on UNDRIVEN */
  /* verilator lint_on UNUSEDSIGNAL */
endinterface
