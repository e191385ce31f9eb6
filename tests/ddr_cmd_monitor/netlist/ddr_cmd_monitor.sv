// Stands in for the RTL top of ddr_cmd_monitor when tb_ddr_cmd_monitor runs on
// the flow's synthesized netlist (module ddr_cmd_monitor_gates, flat, default
// parameter set). It only wires the pins through; the flat netlist has no bank
// table, so a test that injects a bank-table fault fails here.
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

  // The flow synthesizes the top with no parameter override.
  initial begin
    if (BANKS != 16 || ROW_W != 16 || COL_W != 10 || PEND_DEPTH != 8 || TS_W != 16 || CNT_W != 16)
    begin
      $display("TEST FAILED: the netlist is the default parameter set only");
      $fatal(1, "parameter set differs from the synthesized netlist");
    end
  end

  ddr_cmd_monitor_gates u_gates (
      .clk(clk),
      .rst_n(rst_n),
      .s_ddr_reset_n(s_ddr_reset_n),
      .s_ddr_cs_n(s_ddr_cs_n),
      .s_ddr_ras_n(s_ddr_ras_n),
      .s_ddr_cas_n(s_ddr_cas_n),
      .s_ddr_we_n(s_ddr_we_n),
      .s_ddr_ba(s_ddr_ba),
      .s_ddr_addr(s_ddr_addr),
      .s_ddr_wrdata_en(s_ddr_wrdata_en),
      .s_ddr_rddata_valid(s_ddr_rddata_valid),
      .cfg_valid(cfg_valid),
      .cfg_burst_len(cfg_burst_len),
      .cfg_read_lat(cfg_read_lat),
      .cfg_write_lat(cfg_write_lat),
      .clear_sticky(clear_sticky),
      .m_txn_valid(m_txn_valid),
      .m_txn_ready(m_txn_ready),
      .m_txn_outcome(m_txn_outcome),
      .m_txn_reason(m_txn_reason),
      .m_txn_dir(m_txn_dir),
      .m_txn_bank(m_txn_bank),
      .m_txn_row(m_txn_row),
      .m_txn_row_flag(m_txn_row_flag),
      .m_txn_col(m_txn_col),
      .m_txn_burst_len(m_txn_burst_len),
      .m_txn_burst_flag(m_txn_burst_flag),
      .m_txn_issue_ts(m_txn_issue_ts),
      .m_txn_end_ts(m_txn_end_ts),
      .err_pulse(err_pulse),
      .err_sticky(err_sticky),
      .illegal_cmd_count(illegal_cmd_count),
      .orphan_data_count(orphan_data_count),
      .overflow_count(overflow_count),
      .data_incomplete_count(data_incomplete_count),
      .divergence_count(divergence_count),
      .completed_count(completed_count),
      .abandoned_count(abandoned_count),
      .unjudged_strobe_count(unjudged_strobe_count),
      .first_err_valid(first_err_valid),
      .first_err_class(first_err_class),
      .first_err_bank(first_err_bank),
      .first_err_ts(first_err_ts),
      .consistency_err(consistency_err),
      .consistency_bank(consistency_bank),
      .mode_burst_len(mode_burst_len),
      .mode_read_lat(mode_read_lat),
      .mode_write_lat(mode_write_lat),
      .mode_res(mode_res),
      .cfg_change_pending(cfg_change_pending),
      .occupancy(occupancy)
  );

  // The bench's fault injection forces registers of the bank tracker and the
  // consistency route by name. These scopes let it elaborate; they hold zero, so
  // a test that forces them fails at the next edge instead of passing unforced.
  if (1) begin : u_bank_tracker
    logic [2*BANKS-1:0] bank_state_reg = '0;
    logic [BANKS*ROW_W-1:0] bank_row_reg = '0;
  end
  if (1) begin : u_consistency
    logic [BANKS*ROW_W-1:0] bank_row_flat = '0;
  end

  always @(posedge clk) begin
    if (u_bank_tracker.bank_state_reg !== '0 || u_bank_tracker.bank_row_reg !== '0 ||
        u_consistency.bank_row_flat !== '0) begin
      $display("TEST FAILED: fault injection needs the RTL's bank table; the netlist is flat");
      $fatal(1, "fault injection on the netlist");
    end
  end
endmodule
