// ddr_cmd_monitor: passive DDR command-bus monitor. Rebuilds bank, row, mode
// and transaction state from the command pins and data-phase strobes alone and
// publishes one report per transaction plus live error status.
// This level only instantiates and wires the units; it holds no logic.
module ddr_cmd_monitor #(
    parameter BANKS      = 16,
    parameter ROW_W      = 16,
    parameter COL_W      = 10,
    parameter PEND_DEPTH = 8,
    parameter TS_W       = 16,
    parameter CNT_W      = 16
) (
    input  wire                            clk,
    input  wire                            rst_n,
    // Observed controller pins (command, address, data-phase strobes).
    input  wire                            s_ddr_reset_n,
    input  wire                            s_ddr_cs_n,
    input  wire                            s_ddr_ras_n,
    input  wire                            s_ddr_cas_n,
    input  wire                            s_ddr_we_n,
    input  wire [       $clog2(BANKS)-1:0] s_ddr_ba,
    input  wire [               ROW_W-1:0] s_ddr_addr,
    input  wire                            s_ddr_wrdata_en,
    input  wire                            s_ddr_rddata_valid,
    // Quasi-static configuration, possibly from another clock domain.
    input  wire                            cfg_valid,
    input  wire [                     2:0] cfg_burst_len,
    input  wire [                     3:0] cfg_read_lat,
    input  wire [                     3:0] cfg_write_lat,
    input  wire                            clear_sticky,
    // Transaction report, valid/ready.
    output wire                            m_txn_valid,
    input  wire                            m_txn_ready,
    output wire                            m_txn_outcome,
    output wire [                     3:0] m_txn_reason,
    output wire                            m_txn_dir,
    output wire [       $clog2(BANKS)-1:0] m_txn_bank,
    output wire [               ROW_W-1:0] m_txn_row,
    output wire [                     1:0] m_txn_row_flag,
    output wire [               COL_W-1:0] m_txn_col,
    output wire [                     2:0] m_txn_burst_len,
    output wire [                     1:0] m_txn_burst_flag,
    output wire [                TS_W-1:0] m_txn_issue_ts,
    output wire [                TS_W-1:0] m_txn_end_ts,
    // Status.
    output wire [                     4:0] err_pulse,
    output wire [                     4:0] err_sticky,
    output wire [               CNT_W-1:0] illegal_cmd_count,
    output wire [               CNT_W-1:0] orphan_data_count,
    output wire [               CNT_W-1:0] overflow_count,
    output wire [               CNT_W-1:0] data_incomplete_count,
    output wire [               CNT_W-1:0] divergence_count,
    output wire [               CNT_W-1:0] completed_count,
    output wire [               CNT_W-1:0] abandoned_count,
    output wire [               CNT_W-1:0] unjudged_strobe_count,
    output wire                            first_err_valid,
    output wire [                     2:0] first_err_class,
    output wire [       $clog2(BANKS)-1:0] first_err_bank,
    output wire [                TS_W-1:0] first_err_ts,
    output wire                            consistency_err,
    output wire [       $clog2(BANKS)-1:0] consistency_bank,
    output wire [                     2:0] mode_burst_len,
    output wire [                     3:0] mode_read_lat,
    output wire [                     3:0] mode_write_lat,
    output wire [                     1:0] mode_res,
    output wire                            cfg_change_pending,
    output wire [$clog2(PEND_DEPTH+1)-1:0] occupancy
);

  `include "dcm_defs.vh"

  localparam BA_W = $clog2(BANKS);
  localparam OCC_W = $clog2(PEND_DEPTH + 1);

  // Decoded command and registered strobes (S0 outputs, S1 inputs).
  wire                             dev_reset;
  wire [                CMD_W-1:0] cmd_kind;
  wire [                 BA_W-1:0] cmd_bank;
  wire [                ROW_W-1:0] cmd_row;
  wire [                COL_W-1:0] cmd_col;
  wire                             cmd_mr0;
  wire [                 BL_W-1:0] cmd_mode_bl;
  wire [                LAT_W-1:0] cmd_mode_rl;
  wire [                LAT_W-1:0] cmd_mode_wl;
  wire                             cmd_mode_reserved;
  wire                             wr_strobe;
  wire                             rd_strobe;

  // Bank tracker.
  wire [           BANKS*BS_W-1:0] bank_state_flat;
  wire [          BANKS*ROW_W-1:0] bank_row_flat;
  wire [                 BS_W-1:0] cmd_bank_state;
  wire [                ROW_W-1:0] cmd_bank_row;
  wire [                BANKS-1:0] abandon_banks;
  wire [             REASON_W-1:0] abandon_reason;
  wire                             illegal_evt;
  wire                             mr0_write_legal;
  wire                             mode_write_illegal;

  // Pending queue.
  wire [    PEND_DEPTH*LIFE_W-1:0] slot_life_flat;
  wire [  PEND_DEPTH*REASON_W-1:0] slot_reason_flat;
  wire [           PEND_DEPTH-1:0] slot_dir;
  wire [      PEND_DEPTH*BA_W-1:0] slot_bank_flat;
  wire [     PEND_DEPTH*ROW_W-1:0] slot_row_flat;
  wire [     PEND_DEPTH*RES_W-1:0] slot_row_res_flat;
  wire [     PEND_DEPTH*COL_W-1:0] slot_col_flat;
  wire [      PEND_DEPTH*BL_W-1:0] slot_bl_flat;
  wire [     PEND_DEPTH*RES_W-1:0] slot_burst_res_flat;
  wire [      PEND_DEPTH*TS_W-1:0] slot_issue_ts_flat;
  wire [      PEND_DEPTH*TS_W-1:0] slot_end_ts_flat;
  wire [PEND_DEPTH*PEND_DEPTH-1:0] slot_older_flat;
  wire [           PEND_DEPTH-1:0] slot_live;
  wire [           PEND_DEPTH-1:0] alloc_live;
  wire [                LAT_W-1:0] col_lat;
  wire [               DCYC_W-1:0] col_cycles;
  wire                             any_live_after_strobes;
  wire                             any_live_next;
  wire                             overflow_evt;
  wire                             conflict_evt;
  wire                             incomplete_evt;
  wire [                 BA_W-1:0] incomplete_bank;

  // Data framer.
  wire [           PEND_DEPTH-1:0] slot_complete;
  wire [           PEND_DEPTH-1:0] slot_incomplete;
  wire                             col_overlap;
  wire                             orphan_evt;
  wire                             unjudged_evt;

  // Report.
  wire [           PEND_DEPTH-1:0] slot_release;
  wire                             rpt_load;
  wire                             rpt_abandoned;

  // Consistency and status.
  wire                             divergence_evt;
  wire [                 BA_W-1:0] divergence_bank;
  wire [                 TS_W-1:0] ts_now;

  dcm_cmd_decode #(
      .BA_W (BA_W),
      .ROW_W(ROW_W),
      .COL_W(COL_W)
  ) u_cmd_decode (
      .clk               (clk),
      .s_ddr_reset_n     (s_ddr_reset_n),
      .s_ddr_cs_n        (s_ddr_cs_n),
      .s_ddr_ras_n       (s_ddr_ras_n),
      .s_ddr_cas_n       (s_ddr_cas_n),
      .s_ddr_we_n        (s_ddr_we_n),
      .s_ddr_ba          (s_ddr_ba),
      .s_ddr_addr        (s_ddr_addr),
      .s_ddr_wrdata_en   (s_ddr_wrdata_en),
      .s_ddr_rddata_valid(s_ddr_rddata_valid),
      .dev_reset         (dev_reset),
      .cmd_kind          (cmd_kind),
      .cmd_bank          (cmd_bank),
      .cmd_row           (cmd_row),
      .cmd_col           (cmd_col),
      .cmd_mr0           (cmd_mr0),
      .cmd_mode_bl       (cmd_mode_bl),
      .cmd_mode_rl       (cmd_mode_rl),
      .cmd_mode_wl       (cmd_mode_wl),
      .cmd_mode_reserved (cmd_mode_reserved),
      .wr_strobe         (wr_strobe),
      .rd_strobe         (rd_strobe)
  );

  dcm_bank_tracker #(
      .BANKS(BANKS),
      .BA_W (BA_W),
      .ROW_W(ROW_W)
  ) u_bank_tracker (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .dev_reset             (dev_reset),
      .cmd_kind              (cmd_kind),
      .cmd_bank              (cmd_bank),
      .cmd_row               (cmd_row),
      .cmd_mr0               (cmd_mr0),
      .cmd_mode_reserved     (cmd_mode_reserved),
      .any_live_after_strobes(any_live_after_strobes),
      .bank_state_flat       (bank_state_flat),
      .bank_row_flat         (bank_row_flat),
      .cmd_bank_state        (cmd_bank_state),
      .cmd_bank_row          (cmd_bank_row),
      .abandon_banks         (abandon_banks),
      .abandon_reason        (abandon_reason),
      .illegal_evt           (illegal_evt),
      .mr0_write_legal       (mr0_write_legal),
      .mode_write_illegal    (mode_write_illegal)
  );

  dcm_mode_state u_mode_state (
      .clk               (clk),
      .rst_n             (rst_n),
      .dev_reset         (dev_reset),
      .cfg_valid         (cfg_valid),
      .cfg_burst_len     (cfg_burst_len),
      .cfg_read_lat      (cfg_read_lat),
      .cfg_write_lat     (cfg_write_lat),
      .mr0_write_legal   (mr0_write_legal),
      .mode_write_illegal(mode_write_illegal),
      .cmd_mode_bl       (cmd_mode_bl),
      .cmd_mode_rl       (cmd_mode_rl),
      .cmd_mode_wl       (cmd_mode_wl),
      .any_live_next     (any_live_next),
      .mode_res          (mode_res),
      .mode_bl           (mode_burst_len),
      .mode_rl           (mode_read_lat),
      .mode_wl           (mode_write_lat),
      .cfg_change_pending(cfg_change_pending)
  );

  dcm_pend_queue #(
      .PEND_DEPTH(PEND_DEPTH),
      .BANKS     (BANKS),
      .BA_W      (BA_W),
      .ROW_W     (ROW_W),
      .COL_W     (COL_W),
      .TS_W      (TS_W),
      .OCC_W     (OCC_W)
  ) u_pend_queue (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .dev_reset             (dev_reset),
      .ts_now                (ts_now),
      .cmd_kind              (cmd_kind),
      .cmd_bank              (cmd_bank),
      .cmd_col               (cmd_col),
      .cmd_bank_state        (cmd_bank_state),
      .cmd_bank_row          (cmd_bank_row),
      .mode_res              (mode_res),
      .mode_bl               (mode_burst_len),
      .mode_rl               (mode_read_lat),
      .mode_wl               (mode_write_lat),
      .abandon_banks         (abandon_banks),
      .abandon_reason        (abandon_reason),
      .slot_complete         (slot_complete),
      .slot_incomplete       (slot_incomplete),
      .col_overlap           (col_overlap),
      .slot_release          (slot_release),
      .slot_life_flat        (slot_life_flat),
      .slot_reason_flat      (slot_reason_flat),
      .slot_dir              (slot_dir),
      .slot_bank_flat        (slot_bank_flat),
      .slot_row_flat         (slot_row_flat),
      .slot_row_res_flat     (slot_row_res_flat),
      .slot_col_flat         (slot_col_flat),
      .slot_bl_flat          (slot_bl_flat),
      .slot_burst_res_flat   (slot_burst_res_flat),
      .slot_issue_ts_flat    (slot_issue_ts_flat),
      .slot_end_ts_flat      (slot_end_ts_flat),
      .slot_older_flat       (slot_older_flat),
      .slot_live             (slot_live),
      .alloc_live            (alloc_live),
      .col_lat               (col_lat),
      .col_cycles            (col_cycles),
      .any_live_after_strobes(any_live_after_strobes),
      .any_live_next         (any_live_next),
      .occupancy             (occupancy),
      .overflow_evt          (overflow_evt),
      .conflict_evt          (conflict_evt),
      .incomplete_evt        (incomplete_evt),
      .incomplete_bank       (incomplete_bank)
  );

  dcm_data_framer #(
      .PEND_DEPTH(PEND_DEPTH)
  ) u_data_framer (
      .clk            (clk),
      .rst_n          (rst_n),
      .dev_reset      (dev_reset),
      .wr_strobe      (wr_strobe),
      .rd_strobe      (rd_strobe),
      .mode_res       (mode_res),
      .slot_live      (slot_live),
      .slot_dir       (slot_dir),
      .alloc_live     (alloc_live),
      .col_lat        (col_lat),
      .col_cycles     (col_cycles),
      .slot_complete  (slot_complete),
      .slot_incomplete(slot_incomplete),
      .col_overlap    (col_overlap),
      .orphan_evt     (orphan_evt),
      .unjudged_evt   (unjudged_evt)
  );

  dcm_report #(
      .PEND_DEPTH(PEND_DEPTH),
      .BA_W      (BA_W),
      .ROW_W     (ROW_W),
      .COL_W     (COL_W),
      .TS_W      (TS_W)
  ) u_report (
      .clk                (clk),
      .rst_n              (rst_n),
      .ts_now             (ts_now),
      .slot_life_flat     (slot_life_flat),
      .slot_reason_flat   (slot_reason_flat),
      .slot_dir           (slot_dir),
      .slot_bank_flat     (slot_bank_flat),
      .slot_row_flat      (slot_row_flat),
      .slot_row_res_flat  (slot_row_res_flat),
      .slot_col_flat      (slot_col_flat),
      .slot_bl_flat       (slot_bl_flat),
      .slot_burst_res_flat(slot_burst_res_flat),
      .slot_issue_ts_flat (slot_issue_ts_flat),
      .slot_end_ts_flat   (slot_end_ts_flat),
      .slot_older_flat    (slot_older_flat),
      .slot_complete      (slot_complete),
      .slot_incomplete    (slot_incomplete),
      .m_txn_valid        (m_txn_valid),
      .m_txn_ready        (m_txn_ready),
      .m_txn_outcome      (m_txn_outcome),
      .m_txn_reason       (m_txn_reason),
      .m_txn_dir          (m_txn_dir),
      .m_txn_bank         (m_txn_bank),
      .m_txn_row          (m_txn_row),
      .m_txn_row_flag     (m_txn_row_flag),
      .m_txn_col          (m_txn_col),
      .m_txn_burst_len    (m_txn_burst_len),
      .m_txn_burst_flag   (m_txn_burst_flag),
      .m_txn_issue_ts     (m_txn_issue_ts),
      .m_txn_end_ts       (m_txn_end_ts),
      .slot_release       (slot_release),
      .rpt_load           (rpt_load),
      .rpt_abandoned      (rpt_abandoned)
  );

  dcm_consistency #(
      .PEND_DEPTH(PEND_DEPTH),
      .BANKS     (BANKS),
      .BA_W      (BA_W),
      .ROW_W     (ROW_W)
  ) u_consistency (
      .slot_live        (slot_live),
      .slot_bank_flat   (slot_bank_flat),
      .slot_row_flat    (slot_row_flat),
      .slot_row_res_flat(slot_row_res_flat),
      .bank_state_flat  (bank_state_flat),
      .bank_row_flat    (bank_row_flat),
      .divergence_evt   (divergence_evt),
      .divergence_bank  (divergence_bank)
  );

  dcm_status #(
      .BA_W (BA_W),
      .TS_W (TS_W),
      .CNT_W(CNT_W)
  ) u_status (
      .clk                  (clk),
      .rst_n                (rst_n),
      .clear_sticky         (clear_sticky),
      .cmd_bank             (cmd_bank),
      .illegal_evt          (illegal_evt),
      .conflict_evt         (conflict_evt),
      .orphan_evt           (orphan_evt),
      .overflow_evt         (overflow_evt),
      .incomplete_evt       (incomplete_evt),
      .incomplete_bank      (incomplete_bank),
      .divergence_evt       (divergence_evt),
      .divergence_bank      (divergence_bank),
      .rpt_load             (rpt_load),
      .rpt_abandoned        (rpt_abandoned),
      .unjudged_evt         (unjudged_evt),
      .ts_now               (ts_now),
      .err_pulse            (err_pulse),
      .err_sticky           (err_sticky),
      .illegal_cmd_count    (illegal_cmd_count),
      .orphan_data_count    (orphan_data_count),
      .overflow_count       (overflow_count),
      .data_incomplete_count(data_incomplete_count),
      .divergence_count     (divergence_count),
      .completed_count      (completed_count),
      .abandoned_count      (abandoned_count),
      .unjudged_strobe_count(unjudged_strobe_count),
      .first_err_valid      (first_err_valid),
      .first_err_class      (first_err_class),
      .first_err_bank       (first_err_bank),
      .first_err_ts         (first_err_ts),
      .consistency_err      (consistency_err),
      .consistency_bank     (consistency_bank)
  );

endmodule
