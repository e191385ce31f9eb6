// ddr_frame_addr_seq: frame-address sequence checker. Taps a transaction stream
// with the monitor's report fields and checks that each configured stream walks
// its frame-buffer region in raster order, wrapping at its end.
// This level only instantiates and wires the units; it holds no logic.
module ddr_frame_addr_seq #(
    parameter STREAMS = 4,
    parameter BANKS   = 16,
    parameter ROW_W   = 16,
    parameter COL_W   = 10,
    parameter TS_W    = 16,
    parameter CNT_W   = 16
) (
    input  wire                                           clk,
    input  wire                                           rst_n,
    // Tapped transaction stream, observed on both handshake wires.
    input  wire                                           s_txn_valid,
    input  wire                                           s_txn_ready,
    input  wire                                           s_txn_outcome,
    input  wire [                                    3:0] s_txn_reason,
    input  wire                                           s_txn_dir,
    input  wire [                      $clog2(BANKS)-1:0] s_txn_bank,
    input  wire [                              ROW_W-1:0] s_txn_row,
    input  wire [                                    1:0] s_txn_row_flag,
    input  wire [                              COL_W-1:0] s_txn_col,
    input  wire [                                    2:0] s_txn_burst_len,
    input  wire [                                    1:0] s_txn_burst_flag,
    input  wire [                               TS_W-1:0] s_txn_issue_ts,
    input  wire [                               TS_W-1:0] s_txn_end_ts,
    // Quasi-static stream configuration, taken on cfg_apply.
    input  wire                                           cfg_apply,
    input  wire                                           cfg_map,
    input  wire [                            STREAMS-1:0] cfg_enable,
    input  wire [                            STREAMS-1:0] cfg_dir,
    input  wire [STREAMS*(ROW_W+$clog2(BANKS)+COL_W)-1:0] cfg_base,
    input  wire [STREAMS*(ROW_W+$clog2(BANKS)+COL_W)-1:0] cfg_frame_len,
    input  wire [                          STREAMS*3-1:0] cfg_burst_len,
    input  wire                                           clear_sticky,
    // Per-stream state.
    output wire                                           cfg_applied,
    output wire [                            STREAMS-1:0] stream_active,
    output wire [                            STREAMS-1:0] stream_cfg_err,
    output wire [                            STREAMS-1:0] stream_known,
    output wire [STREAMS*(ROW_W+$clog2(BANKS)+COL_W)-1:0] stream_expect,
    output wire [                      STREAMS*CNT_W-1:0] stream_frames,
    output wire [                            STREAMS-1:0] stream_err,
    output wire [STREAMS*(ROW_W+$clog2(BANKS)+COL_W)-1:0] stream_err_addr,
    // Status.
    output wire [                                    5:0] err_pulse,
    output wire [                                    5:0] err_sticky,
    output wire [                              CNT_W-1:0] config_count,
    output wire [                              CNT_W-1:0] jump_count,
    output wire [                              CNT_W-1:0] short_frame_count,
    output wire [                              CNT_W-1:0] lost_count,
    output wire [                              CNT_W-1:0] burst_count,
    output wire [                              CNT_W-1:0] unplaced_count,
    output wire [                              CNT_W-1:0] txn_count,
    output wire [                              CNT_W-1:0] claimed_count,
    output wire                                           first_err_valid,
    output wire [                                    2:0] first_err_class,
    output wire [                                    2:0] first_err_stream,
    output wire [          ROW_W+$clog2(BANKS)+COL_W-1:0] first_err_addr,
    output wire [                               TS_W-1:0] first_err_issue_ts,
    output wire [                               TS_W-1:0] first_err_end_ts
);

  `include "dfs_defs.vh"

  localparam BA_W = $clog2(BANKS);
  localparam ADDR_W = ROW_W + BA_W + COL_W;

  // Tap (T registers, S1 inputs).
  wire                          tap_valid;
  wire                          tap_outcome;
  wire                          tap_unframed;
  wire                          tap_dir;
  wire [            ADDR_W-1:0] tap_addr;
  wire                          tap_placed;
  wire                          tap_burst_known;
  wire [              BL_W-1:0] tap_burst_len;
  wire [              TS_W-1:0] tap_issue_ts;
  wire [              TS_W-1:0] tap_end_ts;

  // Configuration registers and check.
  wire                          cfg_map_cur;
  wire [           STREAMS-1:0] stream_enable;
  wire [           STREAMS-1:0] stream_dir;
  wire [    STREAMS*ADDR_W-1:0] stream_base_flat;
  wire [STREAMS*(ADDR_W+1)-1:0] stream_end_flat;
  wire [      STREAMS*BL_W-1:0] stream_burst_flat;
  wire                          check_now;
  wire                          config_evt;
  wire [      STREAM_IDX_W-1:0] config_stream;
  wire [            ADDR_W-1:0] config_base;

  // Match (M registers, S2).
  wire                          match_valid;
  wire [            ADDR_W-1:0] match_addr;
  wire                          match_outcome;
  wire                          match_unframed;
  wire                          match_burst_ok;
  wire [              TS_W-1:0] match_issue_ts;
  wire [              TS_W-1:0] match_end_ts;
  wire [           STREAMS-1:0] claim;
  wire [            ADDR_W-1:0] match_next;
  wire                          match_wrap;
  wire                          match_at_base;
  wire                          unplaced_evt;
  wire [           STREAMS-1:0] unplaced_drop;

  // Per-stream verdict events.
  wire [           STREAMS-1:0] jump_flat;
  wire [           STREAMS-1:0] short_flat;
  wire [           STREAMS-1:0] lost_flat;
  wire [           STREAMS-1:0] burst_flat;

  dfs_tap #(
      .BA_W  (BA_W),
      .ROW_W (ROW_W),
      .COL_W (COL_W),
      .TS_W  (TS_W),
      .ADDR_W(ADDR_W)
  ) u_tap (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_txn_valid     (s_txn_valid),
      .s_txn_ready     (s_txn_ready),
      .s_txn_outcome   (s_txn_outcome),
      .s_txn_reason    (s_txn_reason),
      .s_txn_dir       (s_txn_dir),
      .s_txn_bank      (s_txn_bank),
      .s_txn_row       (s_txn_row),
      .s_txn_row_flag  (s_txn_row_flag),
      .s_txn_col       (s_txn_col),
      .s_txn_burst_len (s_txn_burst_len),
      .s_txn_burst_flag(s_txn_burst_flag),
      .s_txn_issue_ts  (s_txn_issue_ts),
      .s_txn_end_ts    (s_txn_end_ts),
      .cfg_map         (cfg_map_cur),
      .tap_valid       (tap_valid),
      .tap_outcome     (tap_outcome),
      .tap_unframed    (tap_unframed),
      .tap_dir         (tap_dir),
      .tap_addr        (tap_addr),
      .tap_placed      (tap_placed),
      .tap_burst_known (tap_burst_known),
      .tap_burst_len   (tap_burst_len),
      .tap_issue_ts    (tap_issue_ts),
      .tap_end_ts      (tap_end_ts)
  );

  dfs_config #(
      .STREAMS(STREAMS),
      .ADDR_W (ADDR_W)
  ) u_config (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_apply        (cfg_apply),
      .cfg_map          (cfg_map),
      .cfg_enable       (cfg_enable),
      .cfg_dir          (cfg_dir),
      .cfg_base         (cfg_base),
      .cfg_frame_len    (cfg_frame_len),
      .cfg_burst_len    (cfg_burst_len),
      .map              (cfg_map_cur),
      .stream_enable    (stream_enable),
      .stream_dir       (stream_dir),
      .stream_base_flat (stream_base_flat),
      .stream_end_flat  (stream_end_flat),
      .stream_burst_flat(stream_burst_flat),
      .check_now        (check_now),
      .active           (stream_active),
      .cfg_err          (stream_cfg_err),
      .applied          (cfg_applied),
      .config_evt       (config_evt),
      .config_stream    (config_stream),
      .config_base      (config_base)
  );

  dfs_region_match #(
      .STREAMS(STREAMS),
      .ADDR_W (ADDR_W),
      .TS_W   (TS_W)
  ) u_region_match (
      .clk              (clk),
      .rst_n            (rst_n),
      .tap_valid        (tap_valid),
      .tap_outcome      (tap_outcome),
      .tap_unframed     (tap_unframed),
      .tap_dir          (tap_dir),
      .tap_addr         (tap_addr),
      .tap_placed       (tap_placed),
      .tap_burst_known  (tap_burst_known),
      .tap_burst_len    (tap_burst_len),
      .tap_issue_ts     (tap_issue_ts),
      .tap_end_ts       (tap_end_ts),
      .stream_enable    (stream_enable),
      .stream_dir       (stream_dir),
      .stream_base_flat (stream_base_flat),
      .stream_end_flat  (stream_end_flat),
      .stream_burst_flat(stream_burst_flat),
      .active           (stream_active),
      .applied          (cfg_applied),
      .match_valid      (match_valid),
      .match_addr       (match_addr),
      .match_outcome    (match_outcome),
      .match_unframed   (match_unframed),
      .match_burst_ok   (match_burst_ok),
      .match_issue_ts   (match_issue_ts),
      .match_end_ts     (match_end_ts),
      .claim            (claim),
      .match_next       (match_next),
      .match_wrap       (match_wrap),
      .match_at_base    (match_at_base),
      .unplaced_evt     (unplaced_evt),
      .unplaced_drop    (unplaced_drop)
  );

  genvar stream;
  generate
    for (stream = 0; stream < STREAMS; stream = stream + 1) begin : g_stream
      dfs_stream_tracker #(
          .ADDR_W(ADDR_W),
          .CNT_W (CNT_W)
      ) u_stream_tracker (
          .clk           (clk),
          .rst_n         (rst_n),
          .restart       (check_now),
          .clear_sticky  (clear_sticky),
          .claim         (claim[stream]),
          .drop          (unplaced_drop[stream]),
          .match_addr    (match_addr),
          .match_outcome (match_outcome),
          .match_unframed(match_unframed),
          .match_burst_ok(match_burst_ok),
          .match_next    (match_next),
          .match_wrap    (match_wrap),
          .match_at_base (match_at_base),
          .known         (stream_known[stream]),
          .expect_addr   (stream_expect[stream*ADDR_W+:ADDR_W]),
          .frames        (stream_frames[stream*CNT_W+:CNT_W]),
          .err_flag      (stream_err[stream]),
          .err_addr      (stream_err_addr[stream*ADDR_W+:ADDR_W]),
          .jump_evt      (jump_flat[stream]),
          .short_evt     (short_flat[stream]),
          .lost_evt      (lost_flat[stream]),
          .burst_evt     (burst_flat[stream])
      );
    end
  endgenerate

  dfs_status #(
      .STREAMS(STREAMS),
      .ADDR_W (ADDR_W),
      .TS_W   (TS_W),
      .CNT_W  (CNT_W)
  ) u_status (
      .clk               (clk),
      .rst_n             (rst_n),
      .clear_sticky      (clear_sticky),
      .config_evt        (config_evt),
      .config_stream     (config_stream),
      .config_base       (config_base),
      .claim             (claim),
      .jump_flat         (jump_flat),
      .short_flat        (short_flat),
      .lost_flat         (lost_flat),
      .burst_flat        (burst_flat),
      .unplaced_evt      (unplaced_evt),
      .match_valid       (match_valid),
      .match_addr        (match_addr),
      .match_issue_ts    (match_issue_ts),
      .match_end_ts      (match_end_ts),
      .err_pulse         (err_pulse),
      .err_sticky        (err_sticky),
      .config_count      (config_count),
      .jump_count        (jump_count),
      .short_frame_count (short_frame_count),
      .lost_count        (lost_count),
      .burst_count       (burst_count),
      .unplaced_count    (unplaced_count),
      .txn_count         (txn_count),
      .claimed_count     (claimed_count),
      .first_err_valid   (first_err_valid),
      .first_err_class   (first_err_class),
      .first_err_stream  (first_err_stream),
      .first_err_addr    (first_err_addr),
      .first_err_issue_ts(first_err_issue_ts),
      .first_err_end_ts  (first_err_end_ts)
  );

endmodule
