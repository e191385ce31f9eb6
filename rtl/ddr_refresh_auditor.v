// ddr_refresh_auditor: passive refresh-obligation auditor. Keeps the least and
// the greatest refresh debt consistent with the command pins, an open-bank view,
// and live error status for overdue, excess and open-bank refreshes.
// This level only instantiates and wires the units; it holds no logic.
module ddr_refresh_auditor #(
    parameter BANKS      = 16,
    parameter ROW_W      = 16,
    parameter INTERVAL_W = 16,
    parameter DEBT_W     = 7,
    parameter TS_W       = 16,
    parameter CNT_W      = 16
) (
    input  wire                     clk,
    input  wire                     rst_n,
    // Observed controller command pins.
    input  wire                     s_ddr_reset_n,
    input  wire                     s_ddr_cs_n,
    input  wire                     s_ddr_ras_n,
    input  wire                     s_ddr_cas_n,
    input  wire                     s_ddr_we_n,
    input  wire [$clog2(BANKS)-1:0] s_ddr_ba,
    input  wire [        ROW_W-1:0] s_ddr_addr,
    // Quasi-static settings, taken on a cfg_apply pulse.
    input  wire                     cfg_apply,
    input  wire [   INTERVAL_W-1:0] cfg_interval,
    input  wire [              1:0] cfg_fgr_mode,
    input  wire [              3:0] cfg_postpone_limit,
    input  wire [              3:0] cfg_pullin_limit,
    input  wire                     clear_sticky,
    // Debt bounds and configuration state.
    output wire                     debt_valid,
    output wire [       DEBT_W-1:0] debt_lo,
    output wire [       DEBT_W-1:0] debt_hi,
    output wire                     debt_exact,
    output wire                     debt_waiting,
    output wire [       DEBT_W-1:0] worst_debt,
    output wire [        CNT_W-1:0] refresh_count,
    output wire                     cfg_applied,
    output wire                     cfg_bad,
    // Open-bank view.
    output wire [        BANKS-1:0] bank_open,
    output wire [        BANKS-1:0] bank_unknown,
    // Status.
    output wire [              3:0] err_pulse,
    output wire [              3:0] err_sticky,
    output wire [        CNT_W-1:0] overdue_count,
    output wire [        CNT_W-1:0] excess_count,
    output wire [        CNT_W-1:0] bank_open_count,
    output wire [        CNT_W-1:0] config_count,
    output wire                     first_err_valid,
    output wire [              1:0] first_err_class,
    output wire [$clog2(BANKS)-1:0] first_err_bank,
    output wire [       DEBT_W-1:0] first_err_lo,
    output wire [       DEBT_W-1:0] first_err_hi,
    output wire [         TS_W-1:0] first_err_ts
);

  `include "dra_defs.vh"

  localparam BA_W = $clog2(BANKS);

  // Decoded command (S0 outputs, S1 inputs).
  wire                   dev_reset;
  wire [       BA_W-1:0] cmd_bank;
  wire                   cmd_act;
  wire                   cmd_pre;
  wire                   cmd_pall;
  wire                   cmd_ref;

  // Setting on the pins and setting in force.
  wire                   new_valid;
  wire [DRA_SHIFT_W-1:0] new_shift;
  wire [     DEBT_W-1:0] new_d_hi;
  wire [     DEBT_W-1:0] new_d_lo;
  wire                   config_evt;
  wire                   applied;
  wire                   tracking;
  wire [DRA_SHIFT_W-1:0] cur_shift;
  wire [ INTERVAL_W-1:0] cur_interval_m1;
  wire [     DEBT_W-1:0] cur_lim_hi;
  wire [     DEBT_W-1:0] cur_lim_lo;

  // Timer, bounds and bank view towards the status unit.
  wire                   tick;
  wire                   waiting;
  wire [     DEBT_W-1:0] lo_raw;
  wire [     DEBT_W-1:0] hi_raw;
  wire                   overdue_evt;
  wire                   excess_evt;
  wire                   bank_open_evt;
  wire [       BA_W-1:0] open_bank;

  dra_cmd_in #(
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
      .cmd_bank     (cmd_bank),
      .cmd_act      (cmd_act),
      .cmd_pre      (cmd_pre),
      .cmd_pall     (cmd_pall),
      .cmd_ref      (cmd_ref)
  );

  dra_config #(
      .INTERVAL_W(INTERVAL_W),
      .DEBT_W    (DEBT_W)
  ) u_config (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_apply         (cfg_apply),
      .cfg_interval      (cfg_interval),
      .cfg_fgr_mode      (cfg_fgr_mode),
      .cfg_postpone_limit(cfg_postpone_limit),
      .cfg_pullin_limit  (cfg_pullin_limit),
      .new_valid         (new_valid),
      .new_shift         (new_shift),
      .new_d_hi          (new_d_hi),
      .new_d_lo          (new_d_lo),
      .config_evt        (config_evt),
      .applied           (applied),
      .tracking          (tracking),
      .cfg_bad           (cfg_bad),
      .cur_shift         (cur_shift),
      .cur_interval_m1   (cur_interval_m1),
      .cur_lim_hi        (cur_lim_hi),
      .cur_lim_lo        (cur_lim_lo)
  );

  dra_interval_timer #(
      .INTERVAL_W(INTERVAL_W)
  ) u_interval_timer (
      .clk            (clk),
      .rst_n          (rst_n),
      .tracking       (tracking),
      .dev_reset      (dev_reset),
      .waiting        (waiting),
      .cfg_apply      (cfg_apply),
      .cur_interval_m1(cur_interval_m1),
      .tick           (tick)
  );

  dra_debt_bounds #(
      .DEBT_W(DEBT_W)
  ) u_debt_bounds (
      .clk        (clk),
      .rst_n      (rst_n),
      .tracking   (tracking),
      .dev_reset  (dev_reset),
      .tick       (tick),
      .cmd_ref    (cmd_ref),
      .cmd_act    (cmd_act),
      .cfg_apply  (cfg_apply),
      .new_valid  (new_valid),
      .new_shift  (new_shift),
      .new_d_hi   (new_d_hi),
      .new_d_lo   (new_d_lo),
      .cur_shift  (cur_shift),
      .cur_lim_hi (cur_lim_hi),
      .cur_lim_lo (cur_lim_lo),
      .debt_lo    (debt_lo),
      .debt_hi    (debt_hi),
      .debt_exact (debt_exact),
      .waiting    (waiting),
      .lo_raw     (lo_raw),
      .hi_raw     (hi_raw),
      .overdue_evt(overdue_evt),
      .excess_evt (excess_evt)
  );

  dra_bank_view #(
      .BANKS(BANKS)
  ) u_bank_view (
      .clk          (clk),
      .rst_n        (rst_n),
      .dev_reset    (dev_reset),
      .applied      (applied),
      .cmd_act      (cmd_act),
      .cmd_pre      (cmd_pre),
      .cmd_pall     (cmd_pall),
      .cmd_ref      (cmd_ref),
      .cmd_bank     (cmd_bank),
      .bank_open    (bank_open),
      .bank_unknown (bank_unknown),
      .bank_open_evt(bank_open_evt),
      .open_bank    (open_bank)
  );

  dra_status #(
      .BA_W  (BA_W),
      .DEBT_W(DEBT_W),
      .TS_W  (TS_W),
      .CNT_W (CNT_W)
  ) u_status (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear_sticky   (clear_sticky),
      .cfg_apply      (cfg_apply),
      .tracking       (tracking),
      .cur_shift      (cur_shift),
      .new_shift      (new_shift),
      .cmd_ref        (cmd_ref),
      .overdue_evt    (overdue_evt),
      .excess_evt     (excess_evt),
      .bank_open_evt  (bank_open_evt),
      .config_evt     (config_evt),
      .open_bank      (open_bank),
      .lo_raw         (lo_raw),
      .hi_raw         (hi_raw),
      .err_pulse      (err_pulse),
      .err_sticky     (err_sticky),
      .overdue_count  (overdue_count),
      .excess_count   (excess_count),
      .bank_open_count(bank_open_count),
      .config_count   (config_count),
      .refresh_count  (refresh_count),
      .worst_debt     (worst_debt),
      .first_err_valid(first_err_valid),
      .first_err_class(first_err_class),
      .first_err_bank (first_err_bank),
      .first_err_lo   (first_err_lo),
      .first_err_hi   (first_err_hi),
      .first_err_ts   (first_err_ts)
  );

  assign debt_valid   = tracking;
  assign debt_waiting = waiting;
  assign cfg_applied  = applied;

endmodule
