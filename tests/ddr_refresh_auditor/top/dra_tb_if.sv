// Pin interface between the top-level bench and ddr_refresh_auditor: every
// input the bench drives and every output the scoreboard checks, at the
// default or the small parameter set.
interface dra_tb_if #(
    parameter int BANKS      = 16,
    parameter int ROW_W      = 16,
    parameter int INTERVAL_W = 16,
    parameter int DEBT_W     = 7,
    parameter int TS_W       = 16,
    parameter int CNT_W      = 16
) (
    // The clock is part of the bench's view of the pins; nothing inside uses it.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk
    /* verilator lint_on UNUSEDSIGNAL */
);
  localparam int BA_W = $clog2(BANKS);

  // The bench drives and reads these through a virtual interface, which lint
  // does not follow.
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off UNDRIVEN */
  logic                  rst_n;
  logic                  s_ddr_reset_n;
  logic                  s_ddr_cs_n;
  logic                  s_ddr_ras_n;
  logic                  s_ddr_cas_n;
  logic                  s_ddr_we_n;
  logic [      BA_W-1:0] s_ddr_ba;
  logic [     ROW_W-1:0] s_ddr_addr;
  logic                  cfg_apply;
  logic [INTERVAL_W-1:0] cfg_interval;
  logic [           1:0] cfg_fgr_mode;
  logic [           3:0] cfg_postpone_limit;
  logic [           3:0] cfg_pullin_limit;
  logic                  clear_sticky;
  logic                  debt_valid;
  logic [    DEBT_W-1:0] debt_lo;
  logic [    DEBT_W-1:0] debt_hi;
  logic                  debt_exact;
  logic                  debt_waiting;
  logic [    DEBT_W-1:0] worst_debt;
  logic [     CNT_W-1:0] refresh_count;
  logic                  cfg_applied;
  logic                  cfg_bad;
  logic [     BANKS-1:0] bank_open;
  logic [     BANKS-1:0] bank_unknown;
  logic [           3:0] err_pulse;
  logic [           3:0] err_sticky;
  logic [     CNT_W-1:0] overdue_count;
  logic [     CNT_W-1:0] excess_count;
  logic [     CNT_W-1:0] bank_open_count;
  logic [     CNT_W-1:0] config_count;
  logic                  first_err_valid;
  logic [           1:0] first_err_class;
  logic [      BA_W-1:0] first_err_bank;
  logic [    DEBT_W-1:0] first_err_lo;
  logic [    DEBT_W-1:0] first_err_hi;
  logic [      TS_W-1:0] first_err_ts;

  // The driver changes inputs one time unit after the rising edge; the
  // scoreboard and the model sample at the edge.
  /* verilator lint_on UNDRIVEN */
  /* verilator lint_on UNUSEDSIGNAL */
endinterface
