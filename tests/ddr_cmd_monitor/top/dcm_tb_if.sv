// Pin interface between the top-level bench and ddr_cmd_monitor: every input
// the bench drives and every output the scoreboard checks, at the default or
// the small parameter set.
interface dcm_tb_if #(
    parameter int BANKS      = 16,
    parameter int ROW_W      = 16,
    parameter int COL_W      = 10,
    parameter int PEND_DEPTH = 8,
    parameter int TS_W       = 16,
    parameter int CNT_W      = 16
) (
    input logic clk
);
  localparam int BA_W = $clog2(BANKS);
  localparam int OCC_W = $clog2(PEND_DEPTH + 1);

  // The bench reads these through a virtual interface, which lint does not follow;
  // the clocking block is used the same way.
  /* verilator lint_off UNUSEDSIGNAL */
  logic             rst_n;
  logic             s_ddr_reset_n;
  logic             s_ddr_cs_n;
  logic             s_ddr_ras_n;
  logic             s_ddr_cas_n;
  logic             s_ddr_we_n;
  logic [ BA_W-1:0] s_ddr_ba;
  logic [ROW_W-1:0] s_ddr_addr;
  logic             s_ddr_wrdata_en;
  logic             s_ddr_rddata_valid;
  logic             cfg_valid;
  logic [      2:0] cfg_burst_len;
  logic [      3:0] cfg_read_lat;
  logic [      3:0] cfg_write_lat;
  logic             clear_sticky;
  logic             m_txn_valid;
  logic             m_txn_ready;
  logic             m_txn_outcome;
  logic [      3:0] m_txn_reason;
  logic             m_txn_dir;
  logic [ BA_W-1:0] m_txn_bank;
  logic [ROW_W-1:0] m_txn_row;
  logic [      1:0] m_txn_row_flag;
  logic [COL_W-1:0] m_txn_col;
  logic [      2:0] m_txn_burst_len;
  logic [      1:0] m_txn_burst_flag;
  logic [ TS_W-1:0] m_txn_issue_ts;
  logic [ TS_W-1:0] m_txn_end_ts;
  logic [      4:0] err_pulse;
  logic [      4:0] err_sticky;
  logic [CNT_W-1:0] illegal_cmd_count;
  logic [CNT_W-1:0] orphan_data_count;
  logic [CNT_W-1:0] overflow_count;
  logic [CNT_W-1:0] data_incomplete_count;
  logic [CNT_W-1:0] divergence_count;
  logic [CNT_W-1:0] completed_count;
  logic [CNT_W-1:0] abandoned_count;
  logic [CNT_W-1:0] unjudged_strobe_count;
  logic             first_err_valid;
  logic [      2:0] first_err_class;
  logic [ BA_W-1:0] first_err_bank;
  logic [ TS_W-1:0] first_err_ts;
  logic             consistency_err;
  logic [ BA_W-1:0] consistency_bank;
  logic [      2:0] mode_burst_len;
  logic [      3:0] mode_read_lat;
  logic [      3:0] mode_write_lat;
  logic [      1:0] mode_res;
  logic             cfg_change_pending;
  logic [OCC_W-1:0] occupancy;

  // The driver changes inputs #1 after the rising edge; the monitor and the
  // model sample at the edge, so inputs and outputs are read as the DUT saw them.
  clocking drv_cb @(posedge clk);
    default input #1step output #1;
    output rst_n, s_ddr_reset_n, s_ddr_cs_n, s_ddr_ras_n, s_ddr_cas_n, s_ddr_we_n;
    output s_ddr_ba, s_ddr_addr, s_ddr_wrdata_en, s_ddr_rddata_valid;
    output cfg_valid, cfg_burst_len, cfg_read_lat, cfg_write_lat, clear_sticky, m_txn_ready;
  endclocking
  /* verilator lint_on UNUSEDSIGNAL */
endinterface
