// Values on the pins of ddr_frame_addr_seq in one cycle, the encodings the
// bench uses, and the virtual interface type.

typedef virtual dfs_tb_if #(
    .STREAMS(TB_STREAMS),
    .BANKS  (TB_BANKS),
    .ROW_W  (TB_ROW_W),
    .COL_W  (TB_COL_W),
    .TS_W   (TB_TS_W),
    .CNT_W  (TB_CNT_W)
) dfs_vif_t;

// Encodings of the specification's tables.
localparam bit TB_COMPLETE = 1'b0;
localparam bit TB_ABANDONED = 1'b1;
localparam bit TB_READ = 1'b0;
localparam bit TB_WRITE = 1'b1;
localparam bit [1:0] TB_RES_UNKNOWN = 2'd0;
localparam bit [1:0] TB_RES_KNOWN = 2'd1;
localparam bit [1:0] TB_RES_CONFIG = 2'd2;
localparam bit TB_MAP_RBC = 1'b0;
// Abandon reasons: UNFRAMED is the one the verdicts look at (no class).
localparam bit [3:0] TB_REASON_DATA_INCOMPLETE = 4'd7;
localparam bit [3:0] TB_REASON_UNFRAMED = 4'd8;
localparam int TB_CLASSES = 6;
localparam int TB_C_CONFIG = 0;
localparam int TB_C_JUMP = 1;
localparam int TB_C_SHORT = 2;
localparam int TB_C_LOST = 3;
localparam int TB_C_BURST = 4;
localparam int TB_C_UNPLACED = 5;
localparam longint TB_CNT_MAX = (longint'(1) << TB_CNT_W) - 1;
localparam longint TB_ADDR_SPACE = longint'(1) << TB_ADDR_W;

// Inputs as sampled in the middle of a cycle (held until the edge that ends it).
typedef struct {
  logic                            rst_n;
  logic                            valid;
  logic                            ready;
  logic                            outcome;
  logic [3:0]                      reason;
  logic                            dir;
  logic [TB_BA_W-1:0]              bank;
  logic [TB_ROW_W-1:0]             row;
  logic [1:0]                      row_flag;
  logic [TB_COL_W-1:0]             col;
  logic [2:0]                      burst_len;
  logic [1:0]                      burst_flag;
  logic [TB_TS_W-1:0]              issue_ts;
  logic [TB_TS_W-1:0]              end_ts;
  logic                            cfg_apply;
  logic                            cfg_map;
  logic [TB_STREAMS-1:0]           cfg_enable;
  logic [TB_STREAMS-1:0]           cfg_dir;
  logic [TB_STREAMS*TB_ADDR_W-1:0] cfg_base;
  logic [TB_STREAMS*TB_ADDR_W-1:0] cfg_frame_len;
  logic [TB_STREAMS*3-1:0]         cfg_burst_len;
  logic                            clear_sticky;
} dfs_pins_t;

// Every output of the design in one cycle.
typedef struct {
  logic                            cfg_applied;
  logic [TB_STREAMS-1:0]           stream_active;
  logic [TB_STREAMS-1:0]           stream_cfg_err;
  logic [TB_STREAMS-1:0]           stream_known;
  logic [TB_STREAMS*TB_ADDR_W-1:0] stream_expect;
  logic [TB_STREAMS*TB_CNT_W-1:0]  stream_frames;
  logic [TB_STREAMS-1:0]           stream_err;
  logic [TB_STREAMS*TB_ADDR_W-1:0] stream_err_addr;
  logic [5:0]                      err_pulse;
  logic [5:0]                      err_sticky;
  logic [TB_CNT_W-1:0]             class_count[TB_CLASSES];
  logic [TB_CNT_W-1:0]             txn_count;
  logic [TB_CNT_W-1:0]             claimed_count;
  logic                            first_err_valid;
  logic [2:0]                      first_err_class;
  logic [2:0]                      first_err_stream;
  logic [TB_ADDR_W-1:0]            first_err_addr;
  logic [TB_TS_W-1:0]              first_err_issue_ts;
  logic [TB_TS_W-1:0]              first_err_end_ts;
} dfs_outs_t;

// What the model decided at one edge, for tests and coverage.
typedef struct {
  bit judged;               // a transfer was in S2 at this edge
  bit raised[TB_CLASSES];
  int claim_stream;         // -1: none
  bit anchor;
  bit abandoned_no_anchor;
  bit lost_at_expect;
  bit lost_elsewhere;
  bit wrapped;
  bit wrap_by_abandoned;
  bit unframed_at_expect;   // an unframed transfer at the expected address
  bit unframed_elsewhere;   // an unframed transfer elsewhere or with position unknown
  bit drop_known;           // UNPLACED took a known position away
  bit check_cycle;
  bit check_fail[5];        // C1..C5 failed for some enabled stream
  bit restart_overrode;     // a claimed transfer's update lost to a restart
  bit clear_with_event;
  bit col_cross;            // a claimed burst runs past the last column
  bit map;
} dfs_decision_t;
