// Pin interface between the top-level bench and ddr_frame_addr_seq: every
// input the bench drives and every output the scoreboard checks, at the
// default or the small parameter set, with the bench's cycle number.
// The clock is read by the bench through the virtual interface.
/* verilator lint_off UNUSEDSIGNAL */
interface dfs_tb_if #(
    parameter int STREAMS = 4,
    parameter int BANKS   = 16,
    parameter int ROW_W   = 16,
    parameter int COL_W   = 10,
    parameter int TS_W    = 16,
    parameter int CNT_W   = 16
) (
    input logic clk
);
  localparam int BA_W = $clog2(BANKS);
  localparam int ADDR_W = ROW_W + BA_W + COL_W;

  // The bench reads and writes these through a virtual interface, which lint
  // does not follow.
  /* verilator lint_off UNDRIVEN */
  // Cycle n is the interval ended by edge n: the counter steps at each edge.
  longint                      cycle_no;
  logic                        rst_n;
  logic                        s_txn_valid;
  logic                        s_txn_ready;
  logic                        s_txn_outcome;
  logic   [               3:0] s_txn_reason;
  logic                        s_txn_dir;
  logic   [          BA_W-1:0] s_txn_bank;
  logic   [         ROW_W-1:0] s_txn_row;
  logic   [               1:0] s_txn_row_flag;
  logic   [         COL_W-1:0] s_txn_col;
  logic   [               2:0] s_txn_burst_len;
  logic   [               1:0] s_txn_burst_flag;
  logic   [          TS_W-1:0] s_txn_issue_ts;
  logic   [          TS_W-1:0] s_txn_end_ts;
  logic                        cfg_apply;
  logic                        cfg_map;
  logic   [       STREAMS-1:0] cfg_enable;
  logic   [       STREAMS-1:0] cfg_dir;
  logic   [STREAMS*ADDR_W-1:0] cfg_base;
  logic   [STREAMS*ADDR_W-1:0] cfg_frame_len;
  logic   [     STREAMS*3-1:0] cfg_burst_len;
  logic                        clear_sticky;
  logic                        cfg_applied;
  logic   [       STREAMS-1:0] stream_active;
  logic   [       STREAMS-1:0] stream_cfg_err;
  logic   [       STREAMS-1:0] stream_known;
  logic   [STREAMS*ADDR_W-1:0] stream_expect;
  logic   [ STREAMS*CNT_W-1:0] stream_frames;
  logic   [       STREAMS-1:0] stream_err;
  logic   [STREAMS*ADDR_W-1:0] stream_err_addr;
  logic   [               5:0] err_pulse;
  logic   [               5:0] err_sticky;
  logic   [         CNT_W-1:0] config_count;
  logic   [         CNT_W-1:0] jump_count;
  logic   [         CNT_W-1:0] short_frame_count;
  logic   [         CNT_W-1:0] lost_count;
  logic   [         CNT_W-1:0] burst_count;
  logic   [         CNT_W-1:0] unplaced_count;
  logic   [         CNT_W-1:0] txn_count;
  logic   [         CNT_W-1:0] claimed_count;
  logic                        first_err_valid;
  logic   [               2:0] first_err_class;
  logic   [               2:0] first_err_stream;
  logic   [        ADDR_W-1:0] first_err_addr;
  logic   [          TS_W-1:0] first_err_issue_ts;
  logic   [          TS_W-1:0] first_err_end_ts;
  /* verilator lint_on UNDRIVEN */
endinterface
/* verilator lint_on UNUSEDSIGNAL */
