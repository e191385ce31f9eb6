// Checker environment of the top-level bench: in the middle of every cycle it
// reads every output of the design and compares it with the reference model's
// prediction, then steps the model with the inputs the design samples at the
// coming edge. Checks are counted per output group.

// The bench contract names this class; the file is named for its role.
/* verilator lint_off DECLFILENAME */
class dcs_checker_env;
  localparam int MAX_PRINTED = 25;
  localparam int GROUPS = 9;

  dcs_vif_t dut_if;
  dcs_ref_model model;
  dcs_coverage cov;

  longint cycle;  // cycles sampled; the model's edge count follows it
  int unsigned n_errors;
  int unsigned n_printed;
  longint group_checks[GROUPS];
  longint group_active[GROUPS];  // checks where the expected value was not the idle one
  dcs_out_t pred;
  bit pred_ok;
  bit stop;

  function new(dcs_vif_t vif);
    dut_if = vif;
    model = new();
    cov = new();
    cycle = 0;
    n_errors = 0;
    n_printed = 0;
    foreach (group_checks[g]) group_checks[g] = 0;
    foreach (group_active[g]) group_active[g] = 0;
    pred_ok = 0;
    stop = 0;
  endfunction

  static function string group_name(int g);
    case (g)
      0: return "violation stream";
      1: return "viol_occupancy";
      2: return "err_pulse";
      3: return "err_sticky";
      4: return "err_count";
      5: return "cmd_count";
      6: return "first error";
      7: return "min_spacing";
      default: return "configuration status";
    endcase
  endfunction

  function dcs_in_t sample_inputs();
    dcs_in_t pins;
    pins.rst_n        = dut_if.rst_n;
    pins.ddr_reset_n  = dut_if.s_ddr_reset_n;
    pins.cs_n         = dut_if.s_ddr_cs_n;
    pins.ras_n        = dut_if.s_ddr_ras_n;
    pins.cas_n        = dut_if.s_ddr_cas_n;
    pins.we_n         = dut_if.s_ddr_we_n;
    pins.ba           = dut_if.s_ddr_ba;
    pins.addr         = dut_if.s_ddr_addr;
    pins.cfg_apply    = dut_if.cfg_apply;
    pins.cfg_rule_en  = dut_if.cfg_rule_en;
    pins.cfg_figures  = dut_if.cfg_figures;
    pins.clear_sticky = dut_if.clear_sticky;
    pins.m_viol_ready = dut_if.m_viol_ready;
    return pins;
  endfunction

  function dcs_out_t sample_outputs();
    dcs_out_t o;
    o.m_viol_valid      = dut_if.m_viol_valid;
    o.m_viol_rules      = dut_if.m_viol_rules;
    o.m_viol_kind       = dut_if.m_viol_kind;
    o.m_viol_bank       = dut_if.m_viol_bank;
    o.m_viol_spacing    = dut_if.m_viol_spacing;
    o.m_viol_ts         = dut_if.m_viol_ts;
    o.viol_occupancy    = dut_if.viol_occupancy;
    o.err_pulse         = dut_if.err_pulse;
    o.err_sticky        = dut_if.err_sticky;
    o.err_count         = dut_if.err_count;
    o.cmd_count         = dut_if.cmd_count;
    o.first_err_valid   = dut_if.first_err_valid;
    o.first_err_class   = dut_if.first_err_class;
    o.first_err_bank    = dut_if.first_err_bank;
    o.first_err_spacing = dut_if.first_err_spacing;
    o.first_err_ts      = dut_if.first_err_ts;
    o.min_spacing       = dut_if.min_spacing;
    o.cfg_applied       = dut_if.cfg_applied;
    o.cfg_err           = dut_if.cfg_err;
    return o;
  endfunction

  // Mid-cycle: inputs were driven just after the last edge, outputs settled.
  task run();
    forever begin
      dcs_in_t  pins;
      dcs_out_t out;
      @(negedge dut_if.clk);
      if (stop) continue;
      cycle++;
      out = sample_outputs();
      if (pred_ok) compare_outputs(out, pred);
      pins = sample_inputs();
      model.step(pins);
      cov.sample(model, pins);
      pred_ok = model.synced;
      pred = model.outputs();
    end
  endtask

  function void error(string msg);
    n_errors++;
    if (n_printed < MAX_PRINTED) begin
      n_printed++;
      $display("[%0d] MISMATCH %s", cycle, msg);
      if (n_printed == MAX_PRINTED) $display("[%0d] (further mismatches are counted only)", cycle);
    end
  endfunction

  function void check(bit [3:0] group, string field, logic [255:0] expected, logic [255:0] got,
                      bit active);
    group_checks[group]++;
    if (active) group_active[group]++;
    if (got !== expected) error($sformatf("%s: expected 0x%0h got 0x%0h", field, expected, got));
  endfunction

  function void compare_outputs(dcs_out_t o, dcs_out_t e);
    bit v = e.m_viol_valid;
    check(0, "m_viol_valid", 256'(e.m_viol_valid), 256'(o.m_viol_valid), v);
    check(0, "m_viol_rules", 256'(e.m_viol_rules), 256'(o.m_viol_rules), v);
    check(0, "m_viol_kind", 256'(e.m_viol_kind), 256'(o.m_viol_kind), v);
    check(0, "m_viol_bank", 256'(e.m_viol_bank), 256'(o.m_viol_bank), v);
    check(0, "m_viol_spacing", 256'(e.m_viol_spacing), 256'(o.m_viol_spacing), v);
    check(0, "m_viol_ts", 256'(e.m_viol_ts), 256'(o.m_viol_ts), v);
    check(1, "viol_occupancy", 256'(e.viol_occupancy), 256'(o.viol_occupancy),
          e.viol_occupancy != 0);
    check(2, "err_pulse", 256'(e.err_pulse), 256'(o.err_pulse), e.err_pulse != 0);
    check(3, "err_sticky", 256'(e.err_sticky), 256'(o.err_sticky), e.err_sticky != 0);
    check(4, "err_count", 256'(e.err_count), 256'(o.err_count), e.err_count != 0);
    check(5, "cmd_count", 256'(e.cmd_count), 256'(o.cmd_count), e.cmd_count != 0);
    check(6, "first_err_valid", 256'(e.first_err_valid), 256'(o.first_err_valid),
          e.first_err_valid);
    check(6, "first_err_class", 256'(e.first_err_class), 256'(o.first_err_class),
          e.first_err_valid);
    check(6, "first_err_bank", 256'(e.first_err_bank), 256'(o.first_err_bank), e.first_err_valid);
    check(6, "first_err_spacing", 256'(e.first_err_spacing), 256'(o.first_err_spacing),
          e.first_err_valid);
    check(6, "first_err_ts", 256'(e.first_err_ts), 256'(o.first_err_ts), e.first_err_valid);
    for (int k = 0; k < TB_RULES; k++)
    check(7, $sformatf("min_spacing[%s]", dcs_rule_name(k)),
          256'(e.min_spacing[k*TB_FIG_W+:TB_FIG_W]), 256'(o.min_spacing[k*TB_FIG_W+:TB_FIG_W]),
          e.min_spacing[k*TB_FIG_W+:TB_FIG_W] != TB_FIG_W'(TB_AGE_MAX));
    check(8, "cfg_applied", 256'(e.cfg_applied), 256'(o.cfg_applied), e.cfg_applied);
    check(8, "cfg_err", 256'(e.cfg_err), 256'(o.cfg_err), e.cfg_err != 0);
  endfunction

  function longint checks();
    longint n = 0;
    foreach (group_checks[g]) n += group_checks[g];
    return n;
  endfunction

  // Every group must have been compared; returns the number of groups never checked.
  function int print_summary();
    int missing = 0;
    for (int g = 0; g < GROUPS; g++) begin
      $display("scoreboard: %-22s %0d checks (%0d with a non-idle value)", group_name(g),
               group_checks[g], group_active[g]);
      if (group_checks[g] == 0) missing++;
    end
    $display("scoreboard: %0d cycles, %0d checks, %0d mismatches", cycle, checks(), n_errors);
    return missing;
  endfunction
endclass
/* verilator lint_on DECLFILENAME */
