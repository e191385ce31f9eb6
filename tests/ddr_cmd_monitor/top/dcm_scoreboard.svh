// Checker environment of the top-level bench: samples every DUT pin at each
// rising edge, steps the reference model, compares every output with the
// model's prediction, matches reports one by one and measures the targets.

// Fault injection. A test names the banks to force CLOSED in the bank table
// and the banks whose row the second route reads inverted for one cycle, then
// raises fault_req; tb_ddr_cmd_monitor forces them from the middle of the next
// cycle and counts the injection in fault_done, which tells the environment to
// give the model the same fault before that cycle's edge.
bit [TB_BANKS-1:0] fault_closed_banks = '0;
bit [TB_BANKS-1:0] fault_row_banks = '0;
event fault_req;
int unsigned fault_done = 0;

// The bench contract names this class; the file is named for its role.
/* verilator lint_off DECLFILENAME */
class dcm_checker_env;
  localparam int MAX_PRINTED = 20;
  // A predicted report not seen this many cycles after its cycle is missing.
  localparam int MISSING_GRACE = 16;
  localparam int REASONS = 9;

  dcm_vif_t        dut_if;
  dcm_ref_model    model;

  longint          cycle;  // edges sampled; cycle c ends at edge c
  int unsigned     n_checks;
  int unsigned     n_errors;
  int unsigned     n_printed;

  // Comparison control (fault injection turns it off, a reset brings it back).
  bit              compare_enable;
  bit              resync_wait;
  longint          compare_off_cycle;
  longint          resync_request_cycle;
  int unsigned     model_errors_seen;
  int unsigned     faults_seen;

  // Prediction for the next sampled cycle, and what the last edge compared.
  dcm_out_sample_t pred;
  bit              pred_ok;
  dcm_out_sample_t last_out;
  dcm_out_sample_t last_pred;
  bit              last_compared;
  longint          last_compared_cycle;

  // Report stream: predicted reports not yet seen on the pins, oldest first.
  dcm_model_txn    expected_q                                      [      $];
  longint          expected_cycle_q                                [      $];
  bit              prev_valid;
  bit              prev_ready;
  int unsigned     dut_reports;
  int unsigned     dut_complete;
  int unsigned     dut_abandoned;
  int unsigned     dut_by_reason                                   [REASONS];
  int unsigned     model_reports;
  int unsigned     missing_reports;
  int unsigned     extra_reports;

  // Latency of complete, not back-pressured reports.
  longint          last_ready_low_cycle;
  int              max_latency;
  int unsigned     n_latency;

  // Commands per clock: per attachment, the span from the first to the last
  // command acted on, and the number of commands in it.
  longint          cmd_first;
  longint          cmd_last;
  longint          cmd_count;
  longint          cmd_total;
  longint          cmd_span_total;
  longint          cmd_dropped;

  function new(dcm_vif_t vif);
    dut_if = vif;
    model = new();
    cycle = 0;
    n_checks = 0;
    n_errors = 0;
    n_printed = 0;
    compare_enable = 1;
    resync_wait = 0;
    compare_off_cycle = -1;
    resync_request_cycle = -1;
    model_errors_seen = 0;
    faults_seen = 0;
    pred_ok = 0;
    last_compared = 0;
    last_compared_cycle = -1;
    prev_valid = 0;
    prev_ready = 0;
    dut_reports = 0;
    dut_complete = 0;
    dut_abandoned = 0;
    foreach (dut_by_reason[k]) dut_by_reason[k] = 0;
    model_reports = 0;
    missing_reports = 0;
    extra_reports = 0;
    last_ready_low_cycle = -1;
    max_latency = -1;
    n_latency = 0;
    cmd_first = -1;
    cmd_last = -1;
    cmd_count = 0;
    cmd_total = 0;
    cmd_span_total = 0;
    cmd_dropped = 0;
  endfunction

  // ---------------------------------------------------------------- sampling

  function dcm_in_sample_t sample_inputs();
    dcm_in_sample_t pins;
    pins.rst_n         = dut_if.rst_n;
    pins.ddr_reset_n   = dut_if.s_ddr_reset_n;
    pins.cs_n          = dut_if.s_ddr_cs_n;
    pins.ras_n         = dut_if.s_ddr_ras_n;
    pins.cas_n         = dut_if.s_ddr_cas_n;
    pins.we_n          = dut_if.s_ddr_we_n;
    pins.ba            = dut_if.s_ddr_ba;
    pins.addr          = dut_if.s_ddr_addr;
    pins.wrdata_en     = dut_if.s_ddr_wrdata_en;
    pins.rddata_valid  = dut_if.s_ddr_rddata_valid;
    pins.cfg_valid     = dut_if.cfg_valid;
    pins.cfg_burst_len = dut_if.cfg_burst_len;
    pins.cfg_read_lat  = dut_if.cfg_read_lat;
    pins.cfg_write_lat = dut_if.cfg_write_lat;
    pins.clear_sticky  = dut_if.clear_sticky;
    pins.m_txn_ready   = dut_if.m_txn_ready;
    return pins;
  endfunction

  function dcm_out_sample_t sample_outputs();
    dcm_out_sample_t out;
    out.m_txn_valid             = dut_if.m_txn_valid;
    out.report.m_txn_outcome    = dut_if.m_txn_outcome;
    out.report.m_txn_reason     = dut_if.m_txn_reason;
    out.report.m_txn_dir        = dut_if.m_txn_dir;
    out.report.m_txn_bank       = dut_if.m_txn_bank;
    out.report.m_txn_row        = dut_if.m_txn_row;
    out.report.m_txn_row_flag   = dut_if.m_txn_row_flag;
    out.report.m_txn_col        = dut_if.m_txn_col;
    out.report.m_txn_burst_len  = dut_if.m_txn_burst_len;
    out.report.m_txn_burst_flag = dut_if.m_txn_burst_flag;
    out.report.m_txn_issue_ts   = dut_if.m_txn_issue_ts;
    out.report.m_txn_end_ts     = dut_if.m_txn_end_ts;
    out.err_pulse               = dut_if.err_pulse;
    out.err_sticky              = dut_if.err_sticky;
    out.illegal_cmd_count       = dut_if.illegal_cmd_count;
    out.orphan_data_count       = dut_if.orphan_data_count;
    out.overflow_count          = dut_if.overflow_count;
    out.data_incomplete_count   = dut_if.data_incomplete_count;
    out.divergence_count        = dut_if.divergence_count;
    out.completed_count         = dut_if.completed_count;
    out.abandoned_count         = dut_if.abandoned_count;
    out.unjudged_strobe_count   = dut_if.unjudged_strobe_count;
    out.first_err_valid         = dut_if.first_err_valid;
    out.first_err_class         = dut_if.first_err_class;
    out.first_err_bank          = dut_if.first_err_bank;
    out.first_err_ts            = dut_if.first_err_ts;
    out.consistency_err         = dut_if.consistency_err;
    out.consistency_bank        = dut_if.consistency_bank;
    out.mode_burst_len          = dut_if.mode_burst_len;
    out.mode_read_lat           = dut_if.mode_read_lat;
    out.mode_write_lat          = dut_if.mode_write_lat;
    out.mode_res                = dut_if.mode_res;
    out.cfg_change_pending      = dut_if.cfg_change_pending;
    out.occupancy               = dut_if.occupancy;
    return out;
  endfunction

  // ---------------------------------------------------------------- main loop

  task run();
    forever begin
      dcm_in_sample_t  pins;
      dcm_out_sample_t out;
      @(posedge dut_if.clk);
      // At the edge, before the design's registers update: the outputs of the
      // cycle that ends here and the inputs the design samples now.
      pins = sample_inputs();
      out  = sample_outputs();
      cycle++;
      if (pred_ok) begin
        compare_outputs(out, pred);
        observe_report(out.m_txn_valid, out.report);
        last_out = out;
        last_pred = pred;
        last_compared = 1;
        last_compared_cycle = cycle;
      end
      prev_valid = out.m_txn_valid === 1'b1;
      prev_ready = pins.m_txn_ready === 1'b1;
      if (pins.m_txn_ready !== 1'b1) last_ready_low_cycle = cycle;

      // A fault forced into the design in this cycle corrupts the model too,
      // so every output stays compared through it.
      if (fault_done != faults_seen) begin
        faults_seen = fault_done;
        model.inject_bank_fault(fault_closed_banks, fault_row_banks);
      end
      model.step(pins);
      after_step(pins.rst_n);
    end
  endtask

  function void after_step(logic rst_n);
    bit comparing_before;
    comparing_before = pred_ok;
    if (model.reset_edge() && resync_wait) begin
      // The model restarts from this monitor reset: comparison resumes.
      resync_wait = 0;
      $display("[%0d] dcm_checker_env: comparison resumes after a monitor reset", cycle);
    end
    while (model.model_errors.size() > 0) begin
      string msg;
      msg = model.model_errors.pop_front();
      model_errors_seen++;
      if (compare_enable && !resync_wait) error({"reference model: ", msg});
    end
    pred_ok = compare_enable && !resync_wait && model.synced;
    pred = model.outputs();
    if (pred_ok && !comparing_before) begin
      expected_q.delete();
      expected_cycle_q.delete();
    end
    if (pred_ok && model.loaded_report() != null) begin
      expected_q.push_back(model.loaded_report());
      expected_cycle_q.push_back(cycle + 1);
      model_reports++;
    end
    measure_commands(rst_n);
  endfunction

  // ---------------------------------------------------------------- checking

  function void error(string msg);
    n_errors++;
    if (n_printed < MAX_PRINTED) begin
      n_printed++;
      $display("[%0d] MISMATCH %s", cycle, msg);
      if (n_printed == MAX_PRINTED) $display("[%0d] (further mismatches are counted only)", cycle);
    end
  endfunction

  function void check_field(string field, logic [63:0] expected, logic [63:0] got);
    n_checks++;
    if (got !== expected)
      error($sformatf("cycle %0d field %s: expected 0x%0h got 0x%0h", cycle, field, expected, got));
  endfunction

  function void compare_outputs(dcm_out_sample_t out, dcm_out_sample_t exp);
    check_field("m_txn_valid", 64'(exp.m_txn_valid), 64'(out.m_txn_valid));
    if (exp.m_txn_valid) compare_report(out.report, exp.report);
    check_field("err_pulse", 64'(exp.err_pulse), 64'(out.err_pulse));
    check_field("err_sticky", 64'(exp.err_sticky), 64'(out.err_sticky));
    check_field("illegal_cmd_count", 64'(exp.illegal_cmd_count), 64'(out.illegal_cmd_count));
    check_field("orphan_data_count", 64'(exp.orphan_data_count), 64'(out.orphan_data_count));
    check_field("overflow_count", 64'(exp.overflow_count), 64'(out.overflow_count));
    check_field("data_incomplete_count", 64'(exp.data_incomplete_count),
                64'(out.data_incomplete_count));
    check_field("divergence_count", 64'(exp.divergence_count), 64'(out.divergence_count));
    check_field("completed_count", 64'(exp.completed_count), 64'(out.completed_count));
    check_field("abandoned_count", 64'(exp.abandoned_count), 64'(out.abandoned_count));
    check_field("unjudged_strobe_count", 64'(exp.unjudged_strobe_count),
                64'(out.unjudged_strobe_count));
    check_field("first_err_valid", 64'(exp.first_err_valid), 64'(out.first_err_valid));
    check_field("first_err_class", 64'(exp.first_err_class), 64'(out.first_err_class));
    check_field("first_err_bank", 64'(exp.first_err_bank), 64'(out.first_err_bank));
    check_field("first_err_ts", 64'(exp.first_err_ts), 64'(out.first_err_ts));
    check_field("consistency_err", 64'(exp.consistency_err), 64'(out.consistency_err));
    check_field("consistency_bank", 64'(exp.consistency_bank), 64'(out.consistency_bank));
    check_field("mode_burst_len", 64'(exp.mode_burst_len), 64'(out.mode_burst_len));
    check_field("mode_read_lat", 64'(exp.mode_read_lat), 64'(out.mode_read_lat));
    check_field("mode_write_lat", 64'(exp.mode_write_lat), 64'(out.mode_write_lat));
    check_field("mode_res", 64'(exp.mode_res), 64'(out.mode_res));
    check_field("cfg_change_pending", 64'(exp.cfg_change_pending), 64'(out.cfg_change_pending));
    check_field("occupancy", 64'(exp.occupancy), 64'(out.occupancy));
  endfunction

  function void compare_report(dcm_report_t got, dcm_report_t exp);
    check_field("m_txn_outcome", 64'(exp.m_txn_outcome), 64'(got.m_txn_outcome));
    check_field("m_txn_reason", 64'(exp.m_txn_reason), 64'(got.m_txn_reason));
    check_field("m_txn_dir", 64'(exp.m_txn_dir), 64'(got.m_txn_dir));
    check_field("m_txn_bank", 64'(exp.m_txn_bank), 64'(got.m_txn_bank));
    check_field("m_txn_row", 64'(exp.m_txn_row), 64'(got.m_txn_row));
    check_field("m_txn_row_flag", 64'(exp.m_txn_row_flag), 64'(got.m_txn_row_flag));
    check_field("m_txn_col", 64'(exp.m_txn_col), 64'(got.m_txn_col));
    check_field("m_txn_burst_len", 64'(exp.m_txn_burst_len), 64'(got.m_txn_burst_len));
    check_field("m_txn_burst_flag", 64'(exp.m_txn_burst_flag), 64'(got.m_txn_burst_flag));
    check_field("m_txn_issue_ts", 64'(exp.m_txn_issue_ts), 64'(got.m_txn_issue_ts));
    check_field("m_txn_end_ts", 64'(exp.m_txn_end_ts), 64'(got.m_txn_end_ts));
  endfunction

  static function string report_text(dcm_report_t out);
    return $sformatf(
        "outcome %0d reason %0d dir %0d bank %0d row 0x%0h/%0d col 0x%0h burst %0d/%0d issue_ts %0d end_ts %0d",
        out.m_txn_outcome,
        out.m_txn_reason,
        out.m_txn_dir,
        out.m_txn_bank,
        out.m_txn_row,
        out.m_txn_row_flag,
        out.m_txn_col,
        out.m_txn_burst_len,
        out.m_txn_burst_flag,
        out.m_txn_issue_ts,
        out.m_txn_end_ts
    );
  endfunction

  // A report appears on the pins in a cycle with m_txn_valid high that follows
  // a cycle without a report or a transfer. Each one is matched against the
  // model's reports in order; a skipped prediction is a missing report.
  function void observe_report(logic valid, dcm_report_t out);
    bit new_report;
    new_report = valid === 1'b1 && (!prev_valid || prev_ready);
    if (new_report) begin
      int found;
      dut_reports++;
      if (out.m_txn_outcome === 1'b1) dut_abandoned++;
      else dut_complete++;
      if (int'(out.m_txn_reason) < REASONS) dut_by_reason[out.m_txn_reason]++;
      found = -1;
      foreach (expected_q[i])
      if (out === dcm_ref_model::report_fields(expected_q[i])) begin
        found = i;
        break;
      end
      n_checks++;
      if (found < 0) begin
        extra_reports++;
        error($sformatf(
              "unpredicted report on the pins: %s; next predicted: %s",
              report_text(
                  out
              ),
              expected_q.size() > 0 ? expected_q[0].describe() : "none"
              ));
      end else begin
        dcm_model_txn txn;
        longint       due;
        for (int i = 0; i < found; i++) missing_report("skipped");
        txn = expected_q.pop_front();
        due = expected_cycle_q.pop_front();
        if (due != cycle)
          error($sformatf(
                "report due in cycle %0d shown in cycle %0d: %s", due, cycle, txn.describe()));
        measure_latency(txn);
      end
    end
    while (expected_cycle_q.size() > 0 && expected_cycle_q[0] + longint'(MISSING_GRACE) < cycle)
    missing_report("not published");
  endfunction

  function void missing_report(string how);
    dcm_model_txn txn;
    longint       due;
    txn = expected_q.pop_front();
    due = expected_cycle_q.pop_front();
    missing_reports++;
    error($sformatf("predicted report for cycle %0d %s: %s", due, how, txn.describe()));
  endfunction

  // Latency: cycle the report appeared minus the pin cycle of its last data
  // beat (one before the S1 cycle it completed in), for complete reports under
  // the specification's condition: m_txn_ready high since the last kept slot
  // was loaded, that is high from that beat until the report and no slot
  // kept from a stall when it completed (those go first).
  function void measure_latency(dcm_model_txn txn);
    longint beat_cycle;
    int     latency;
    if (txn.life != RM_LIFE_DONE) return;
    if (txn.kept_ahead != 0) return;
    beat_cycle = txn.end_cycle - 1;
    if (last_ready_low_cycle >= beat_cycle) return;
    latency = int'(cycle - beat_cycle);
    n_latency++;
    if (latency > max_latency) max_latency = latency;
  endfunction

  function void measure_commands(logic rst_n);
    if (rst_n !== 1'b1) begin
      close_command_span();
      return;
    end
    if (!model.synced) return;
    if (model.command_dropped()) cmd_dropped++;
    if (model.command_taken()) begin
      if (cmd_first < 0) cmd_first = cycle;
      cmd_last = cycle;
      cmd_count++;
    end
  endfunction

  function void close_command_span();
    if (cmd_first >= 0) begin
      cmd_total += cmd_count;
      cmd_span_total += cmd_last - cmd_first + 1;
    end
    cmd_first = -1;
    cmd_last  = -1;
    cmd_count = 0;
  endfunction

  // ---------------------------------------------------------------- contract

  function void set_compare(bit enable);
    if (!enable) begin
      if (compare_enable) compare_off_cycle = cycle;
      compare_enable = 0;
      resync_wait = 0;
      pred_ok = 0;
      expected_q.delete();
      expected_cycle_q.delete();
      $display("[%0d] dcm_checker_env: comparison off", cycle);
    end else if (!compare_enable) begin
      // The design's state is not trusted until a monitor reset.
      compare_enable = 1;
      resync_wait = 1;
      resync_request_cycle = cycle;
      $display("[%0d] dcm_checker_env: comparison on from the next monitor reset", cycle);
    end
  endfunction

  function int unsigned errors();
    return n_errors;
  endfunction

  function int unsigned checks();
    return n_checks;
  endfunction

  function int max_report_latency();
    return max_latency;
  endfunction

  function int unsigned latency_samples();
    return n_latency;
  endfunction

  // Commands acted on per cycle over the spans of command activity; -1 when
  // no command was seen.
  function real commands_per_clock();
    longint commands;
    longint span;
    commands = cmd_total + cmd_count;
    span = cmd_span_total + (cmd_first >= 0 ? cmd_last - cmd_first + 1 : 0);
    if (span <= 0) return -1.0;
    return real'(commands) / real'(span);
  endfunction

  function longint command_cycles();
    return cmd_span_total + (cmd_first >= 0 ? cmd_last - cmd_first + 1 : 0);
  endfunction

  function void final_check();
    int unsigned overdue;
    if (n_checks == 0) error("end of test: the environment compared nothing");
    if (resync_wait)
      error($sformatf(
            "end of test: comparison asked back in cycle %0d but no monitor reset followed",
            resync_request_cycle
            ));
    if (!compare_enable) begin
      $display("[%0d] dcm_checker_env: comparison off since cycle %0d; end-of-test checks skipped",
               cycle, compare_off_cycle);
      return;
    end
    if (!last_compared) begin
      error("end of test: no cycle was compared with the model");
      return;
    end
    // Every counter and status output of the last compared cycle, again.
    compare_outputs(last_out, last_pred);
    // Predictions due by the last compared cycle must have been seen.
    overdue = 0;
    foreach (expected_cycle_q[i]) if (expected_cycle_q[i] <= last_compared_cycle) overdue++;
    repeat (overdue) missing_report("never published");
    foreach (expected_q[i])
    $display("[%0d] dcm_checker_env: in flight at the end: %s", cycle, expected_q[i].describe());
    foreach (model.pend_q[i])
    $display(
        "[%0d] dcm_checker_env: pending in the model at the end: %s",
        cycle,
        model.pend_q[i].describe()
    );
    if (extra_reports != 0 || missing_reports != 0)
      $display(
          "[%0d] dcm_checker_env: %0d unpredicted and %0d missing reports",
          cycle,
          extra_reports,
          missing_reports
      );
  endfunction

  function void print_summary();
    string by_reason;
    real   rate;
    by_reason = "";
    for (int k = 1; k < REASONS; k++) begin
      rm_reason_e reason;
      reason = rm_reason_e'(k);
      // Enum names without their "RM_REASON_" prefix.
      by_reason = {
        by_reason,
        $sformatf(" %s=%0d", reason.name().substr(10, reason.name().len() - 1), dut_by_reason[k])
      };
    end
    $display("dcm_checker_env: cycles=%0d checks=%0d errors=%0d", cycle, n_checks, n_errors);
    $display("dcm_checker_env: reports seen=%0d (complete=%0d abandoned=%0d) predicted=%0d",
             dut_reports, dut_complete, dut_abandoned, model_reports);
    $display("dcm_checker_env: abandoned by reason:%s", by_reason);
    $display("dcm_checker_env: unpredicted reports=%0d missing reports=%0d", extra_reports,
             missing_reports);
    $display("max report latency = %0d cycles (target <= 2), samples=%0d", max_latency, n_latency);
    rate = commands_per_clock();
    if (rate >= 0.0)
      $display(
          "commands acted on per clock = %0.3f, %0d commands in %0d cycles, %0d dropped",
          rate,
          cmd_total + cmd_count,
          command_cycles(),
          cmd_dropped
      );
    else $display("commands acted on per clock: none acted on");
  endfunction
endclass
/* verilator lint_on DECLFILENAME */
