// Tests of the top-level bench. Each drives the monitor through the
// controller model while the checker environment compares every output with
// the reference model; each also checks its own targets on the pins, with
// expected values from the specification and from what the stimulus drove.

// Several classes share this file, and their members are reached through
// handles, which the lint's used-signal analysis does not follow.
/* verilator lint_off DECLFILENAME */
/* verilator lint_off UNUSEDSIGNAL */

// One bit per bank.
typedef bit [TB_BANKS-1:0] tst_bank_mask_t;

// A report as it appeared on m_txn_*, with the first cycle it was shown and
// the cycle at whose ending edge it was transferred (-1 while it is not).
typedef struct {
  longint              cycle;
  longint              taken;
  logic                outcome;
  logic [3:0]          reason;
  logic                dir;
  logic [TB_BA_W-1:0]  bank;
  logic [TB_ROW_W-1:0] row;
  logic [1:0]          row_flag;
  logic [TB_COL_W-1:0] col;
  logic [2:0]          bl;
  logic [1:0]          bflag;
  logic [TB_TS_W-1:0]  issue_ts;
  logic [TB_TS_W-1:0]  end_ts;
} tst_report_t;

// Status outputs in one cycle.
typedef struct {
  logic                valid;
  logic [4:0]          pulse;
  logic [4:0]          sticky;
  logic [TB_CNT_W-1:0] illegal;
  logic [TB_CNT_W-1:0] orphan;
  logic [TB_CNT_W-1:0] overflow;
  logic [TB_CNT_W-1:0] incomplete;
  logic [TB_CNT_W-1:0] divergence;
  logic [TB_CNT_W-1:0] completed;
  logic [TB_CNT_W-1:0] abandoned;
  logic [TB_CNT_W-1:0] unjudged;
  logic                first_valid;
  logic [2:0]          first_class;
  logic [TB_BA_W-1:0]  first_bank;
  logic                consistency_err;
  logic [TB_BA_W-1:0]  consistency_bank;
  logic [2:0]          mode_bl;
  logic [3:0]          mode_rl;
  logic [3:0]          mode_wl;
  logic [1:0]          mode_res;
  logic                pending;
  logic [TB_OCC_W-1:0] occupancy;
} tst_snap_t;

// Watches the pins in the middle of every cycle: status history, reports
// in the order shown, pulses, and the hold rule of a stalled report.
class dcm_test_watch;
  dcm_vif_t vif;
  dcm_ctrl_stim stim;
  longint cycle;  // cycle of the last sample: the one after edge `cycle`
  tst_snap_t hist[$];  // hist[c-1] is cycle c
  tst_report_t seen[$];
  int unsigned pulse_count[5];
  bit prev_valid;
  bit prev_ready;
  tst_report_t held;
  int unsigned hold_breaks;

  function new(dcm_vif_t vif_h, dcm_ctrl_stim stim_h);
    vif   = vif_h;
    stim  = stim_h;
    cycle = 0;
    foreach (pulse_count[i]) pulse_count[i] = 0;
    prev_valid  = 0;
    prev_ready  = 0;
    hold_breaks = 0;
  endfunction

  function tst_report_t sample_report();
    tst_report_t r;
    r.cycle = cycle;
    r.taken = -1;
    r.outcome = vif.m_txn_outcome;
    r.reason = vif.m_txn_reason;
    r.dir = vif.m_txn_dir;
    r.bank = vif.m_txn_bank;
    r.row = vif.m_txn_row;
    r.row_flag = vif.m_txn_row_flag;
    r.col = vif.m_txn_col;
    r.bl = vif.m_txn_burst_len;
    r.bflag = vif.m_txn_burst_flag;
    r.issue_ts = vif.m_txn_issue_ts;
    r.end_ts = vif.m_txn_end_ts;
    return r;
  endfunction

  static function bit same_fields(tst_report_t a, tst_report_t b);
    return a.outcome === b.outcome && a.reason === b.reason && a.dir === b.dir &&
        a.bank === b.bank && a.row === b.row && a.row_flag === b.row_flag && a.col === b.col &&
        a.bl === b.bl && a.bflag === b.bflag && a.issue_ts === b.issue_ts &&
        a.end_ts === b.end_ts;
  endfunction

  task run();
    forever begin
      tst_snap_t s;
      bit        valid;
      @(negedge vif.clk);
      cycle++;
      s.valid = vif.m_txn_valid;
      s.pulse = vif.err_pulse;
      s.sticky = vif.err_sticky;
      s.illegal = vif.illegal_cmd_count;
      s.orphan = vif.orphan_data_count;
      s.overflow = vif.overflow_count;
      s.incomplete = vif.data_incomplete_count;
      s.divergence = vif.divergence_count;
      s.completed = vif.completed_count;
      s.abandoned = vif.abandoned_count;
      s.unjudged = vif.unjudged_strobe_count;
      s.first_valid = vif.first_err_valid;
      s.first_class = vif.first_err_class;
      s.first_bank = vif.first_err_bank;
      s.consistency_err = vif.consistency_err;
      s.consistency_bank = vif.consistency_bank;
      s.mode_bl = vif.mode_burst_len;
      s.mode_rl = vif.mode_read_lat;
      s.mode_wl = vif.mode_write_lat;
      s.mode_res = vif.mode_res;
      s.pending = vif.cfg_change_pending;
      s.occupancy = vif.occupancy;
      hist.push_back(s);
      foreach (pulse_count[i]) if (s.pulse[i] === 1'b1) pulse_count[i]++;
      valid = vif.m_txn_valid === 1'b1;
      if (valid && (!prev_valid || prev_ready)) begin
        held = sample_report();
        seen.push_back(held);
      end else if (valid && !same_fields(held, sample_report())) hold_breaks++;
      if (valid && vif.m_txn_ready === 1'b1) seen[seen.size()-1].taken = cycle;
      prev_valid = valid;
      prev_ready = vif.m_txn_ready === 1'b1;
    end
  endtask

  function tst_snap_t at(longint c);
    if (c < 1 || c > longint'(hist.size())) return hist[hist.size()-1];
    return hist[c-1];
  endfunction

  function tst_snap_t now();
    return hist[hist.size()-1];
  endfunction

  function logic sticky_now(int cls);
    tst_snap_t s = now();
    return s.sticky[cls];
  endfunction

  function logic pulse_at(longint c, int cls);
    tst_snap_t s = at(c);
    return s.pulse[cls];
  endfunction

  // Index of the latest report with this column and bank, -1 if none.
  function int find(bit [TB_COL_W-1:0] col, int bank);
    for (int i = seen.size() - 1; i >= 0; i--)
    if (seen[i].col === col && seen[i].bank === TB_BA_W'(bank)) return i;
    return -1;
  endfunction

  function int count_pulses(int cls, longint from_cycle);
    int n = 0;
    for (longint c = from_cycle; c <= longint'(hist.size()); c++)
    if (hist[c-1].pulse[cls] === 1'b1) n++;
    return n;
  endfunction
endclass

class dcm_test;
  string          name;
  int unsigned    seed;
  dcm_vif_t       vif;
  dcm_checker_env env;
  dcm_ctrl_stim   gen;
  dcm_coverage    cov;
  dcm_test_watch  watch;
  stim_cfg_t      start_cfg;
  bit             one_edge_power_up;
  bit             needs_latency;
  bit             compare_reports;
  int unsigned    watchdog_cycles;
  int unsigned    own_checks;
  int unsigned    own_fails;

  function new(string test_name, dcm_vif_t test_vif, int unsigned test_seed);
    name = test_name;
    vif = test_vif;
    seed = test_seed;
    start_cfg = stim_cfg(1, 3'd1, 4'd4, 4'd3);
    one_edge_power_up = 0;
    needs_latency = 1;
    compare_reports = 1;
    watchdog_cycles = 200000;
    own_checks = 0;
    own_fails = 0;
  endfunction

  // Chooses the configuration pins at time 0; runs after seeding.
  virtual function void configure();
  endfunction

  virtual task body();
  endtask

  // ------------------------------------------------------------ checking

  function void expect_eq(string what, logic [63:0] got, logic [63:0] exp);
    own_checks++;
    if (got !== exp) begin
      own_fails++;
      $display("[%0d] CHECK FAILED %s: expected 0x%0h got 0x%0h", gen.k, what, exp, got);
    end
  endfunction

  function void expect_true(string what, bit cond);
    own_checks++;
    if (cond !== 1'b1) begin
      own_fails++;
      $display("[%0d] CHECK FAILED %s", gen.k, what);
    end
  endfunction

  // The report of the column command (col, bank) as shown on the pins.
  function void expect_report(string what, bit [TB_COL_W-1:0] col, int bank, bit outcome,
                              bit [3:0] reason);
    int i = watch.find(col, bank);
    expect_true({what, ": report published"}, i >= 0);
    if (i < 0) return;
    expect_eq({what, ": outcome"}, 64'(watch.seen[i].outcome), 64'(outcome));
    expect_eq({what, ": reason"}, 64'(watch.seen[i].reason), 64'(reason));
  endfunction

  function void expect_flags(string what, bit [TB_COL_W-1:0] col, int bank, bit [1:0] row_flag,
                             bit [1:0] bflag, bit [2:0] bl);
    int i = watch.find(col, bank);
    expect_true({what, ": report published"}, i >= 0);
    if (i < 0) return;
    expect_eq({what, ": row flag"}, 64'(watch.seen[i].row_flag), 64'(row_flag));
    expect_eq({what, ": burst flag"}, 64'(watch.seen[i].bflag), 64'(bflag));
    expect_eq({what, ": burst length"}, 64'(watch.seen[i].bl), 64'(bl));
  endfunction

  // Every report on the pins against the stimulus view, in order and cycle.
  function void check_reports();
    dcm_stim_txn exp_q       [$];
    int          shown;
    int          printed = 0;
    foreach (gen.view.published[i])
    if (gen.view.published[i].rpt_cycle <= watch.cycle) exp_q.push_back(gen.view.published[i]);
    shown = watch.seen.size();
    expect_eq("reports on the pins vs the stimulus view", 64'(shown), 64'(exp_q.size()));
    for (int i = 0; i < shown && i < exp_q.size(); i++) begin
      tst_report_t r = watch.seen[i];
      dcm_stim_txn t = exp_q[i];
      bit ok;
      ok = r.cycle == t.rpt_cycle && r.outcome === t.outcome && r.reason === t.reason &&
          r.dir === t.dir && r.bank === TB_BA_W'(t.bank) && r.row === t.row &&
          r.row_flag === t.row_flag && r.col === t.col && r.bl === t.bl && r.bflag === t.bflag &&
          r.issue_ts === t.issue_ts && r.end_ts === t.end_ts;
      own_checks++;
      if (!ok) begin
        own_fails++;
        if (printed < 10) begin
          printed++;
          $display(
              "REPORT MISMATCH %0d: pins cycle %0d outcome %0d reason %0d %s bank %0d row 0x%0h/%0d col 0x%0h burst %0d/%0d ts %0d..%0d",
              i, r.cycle, r.outcome, r.reason, r.dir ? "WR" : "RD", r.bank, r.row, r.row_flag,
              r.col, r.bl, r.bflag, r.issue_ts, r.end_ts);
          $display("  expected cycle %0d: %s", t.rpt_cycle, t.describe());
        end
      end
    end
    expect_eq("stalled report held on m_txn_*", 64'(watch.hold_breaks), 64'(0));
  endfunction

  // ------------------------------------------------------------ flow

  task start(int reset_cycles = 10, int blind_cycles = 30);
    gen.monitor_reset(reset_cycles);
    gen.idle(blind_cycles);
  endtask

  task settle(int cycles = 3);
    gen.idle(cycles);
  endtask

  // Forces the banks of closed_mask CLOSED in the design's bank table from
  // the middle of the next cycle on, and inverts the rows of row_mask where
  // the second route reads them, in that cycle only; the model takes the same
  // faults. The command acted on in that cycle must leave the table alone:
  // call it after at least two idle cycles.
  function void inject_fault(tst_bank_mask_t closed_mask, tst_bank_mask_t row_mask);
    fault_closed_banks = closed_mask;
    fault_row_banks = row_mask;
    ->fault_req;
  endfunction

  function int other_bank(int bank);
    return (bank + 1 + int'(dcm_ctrl_stim::rnd(TB_BANKS - 1))) % TB_BANKS;
  endfunction

  function bit [TB_ROW_W-1:0] rnd_row();
    return TB_ROW_W'($urandom);
  endfunction

  function void fail(string why);
    $display("TEST FAILED: %s seed=%0d %s", name, seed, why);
    env.print_summary();
    $fatal(1, "TEST FAILED: %s", name);
  endfunction

  task watchdog();
    repeat (watchdog_cycles) @(posedge vif.clk);
    fail($sformatf("watchdog: no end after %0d cycles", watchdog_cycles));
  endtask

  task run();
    void'($urandom(seed == 0 ? 32'd1 : seed));
    configure();
    gen   = new(vif, start_cfg, one_edge_power_up);
    env   = new(vif);
    cov   = new(vif, gen);
    watch = new(vif, gen);
    fork
      env.run();
      cov.run();
      watch.run();
      watchdog();
    join_none
    $display("[0] test %s seed %0d: configuration pins 0x%03h", name, seed, start_cfg);
    gen.prime();
    body();
    gen.drain(8);
    finish();
  endtask

  function void finish();
    string why;
    int    latency;
    int    samples;
    env.final_check();
    if (compare_reports) check_reports();
    env.print_summary();
    latency = env.max_report_latency();
    samples = int'(env.latency_samples());
    $display(
        "stimulus: %0d cycles, %0d column commands, %0d strobes dropped, %0d swapped, %0d extra, %0d device resets, %0d monitor resets, %0d configuration changes",
        gen.k, gen.n_col_issued, gen.n_strobes_dropped, gen.n_strobes_swapped, gen.n_strobes_extra,
        gen.n_dev_resets, gen.n_mon_resets, gen.n_cfg_changes);
    $display("test checks: %0d evaluated, %0d failed", own_checks, own_fails);
    why = "";
    if (env.checks() == 0) why = {why, " the environment compared nothing;"};
    if (env.errors() != 0) why = {why, $sformatf(" %0d environment mismatches;", env.errors())};
    if (own_fails != 0) why = {why, $sformatf(" %0d test checks failed;", own_fails)};
    if (samples > 0 && latency > 2)
      why = {why, $sformatf(" report latency %0d cycles above the target of 2;", latency)};
    if (needs_latency && samples == 0) why = {why, " report latency not measured;"};
    if (why != "") fail(why);
    $display("TEST PASSED: %s seed=%0d checks=%0d", name, seed, env.checks() + own_checks);
    $finish;
  endfunction
endclass

// ------------------------------------------------------------------ tests

// ACTIVATE, column command, data, report, at every burst length and a spread
// of latencies, with read and write latencies that differ so that windows
// finish out of issue order.
class tst_main_path extends dcm_test;
  function new(string test_name, dcm_vif_t test_vif, int unsigned test_seed);
    super.new(test_name, test_vif, test_seed);
    start_cfg = stim_cfg(0, 3'd1, 4'd4, 4'd3);
  endfunction

  task body();
    int pairs        [6][2];
    int out_of_order;
    int expected_ooo;
    pairs = '{'{2, 1}, '{15, 15}, '{12, 3}, '{3, 12}, '{0, 0}, '{0, 0}};
    out_of_order = 0;
    expected_ooo = 0;
    start();
    for (int bl = 1; bl <= 4; bl++)
      for (int p = 0; p < 6; p++) begin
        int rl = pairs[p][0];
        int wl = pairs[p][1];
        int b1;
        int b2;
        bit [TB_ROW_W-1:0] row1;
        bit [TB_ROW_W-1:0] row2;
        bit [TB_COL_W-1:0] c1;
        bit [TB_COL_W-1:0] c2;
        longint p1;
        longint p2;
        dcm_stim_txn t;
        if (rl == 0) begin
          rl = 2 + int'(dcm_ctrl_stim::rnd(14));
          wl = 1 + int'(dcm_ctrl_stim::rnd(15));
        end
        gen.resync(3'(bl), 4'(rl), 4'(wl));
        b1   = int'(dcm_ctrl_stim::rnd(TB_BANKS));
        b2   = other_bank(b1);
        row1 = rnd_row();
        row2 = rnd_row();
        // ACTIVATE, READ, data, report.
        gen.act(b1, row1);
        gen.idle(1 + int'(dcm_ctrl_stim::rnd(3)));
        c1 = gen.tag();
        gen.col_when_free(0, b1, c1);
        // ACTIVATE, WRITE, data, report.
        gen.act(b2, row2);
        c2 = gen.tag();
        gen.col_when_free(1, b2, c2);
        gen.drain(2);
        check_path("read", c1, b1, 0, row1, 3'(bl));
        check_path("write", c2, b2, 1, row2, 3'(bl));
        // The longer latency first, the shorter one next cycle.
        if (rl != wl) begin
          bit dir_long = rl > wl ? 0 : 1;
          c1 = gen.tag();
          gen.col_when_free(dir_long, dir_long ? b2 : b1, c1);
          p1 = gen.last_col_pin;
          c2 = gen.tag();
          gen.col_when_free(!dir_long, dir_long ? b1 : b2, c2);
          p2 = gen.last_col_pin;
          gen.drain(2);
          t = gen.view.by_pin[p1];
          if (p2 == p1 + 1 && gen.view.by_pin[p2].win_last < t.win_last) begin
            expected_ooo++;
            if (watch.find(c2, dir_long ? b1 : b2) < watch.find(c1, dir_long ? b2 : b1))
              out_of_order++;
          end
        end
      end
    expect_true("some windows were issued to finish out of order", expected_ooo > 0);
    expect_eq("reports published in completion order", 64'(out_of_order), 64'(expected_ooo));
  endtask

  // Complete, row and burst KNOWN, within 2 cycles of the last beat.
  function void check_path(string what, bit [TB_COL_W-1:0] col, int bank, bit dir,
                           bit [TB_ROW_W-1:0] row, bit [2:0] bl);
    int          i = watch.find(col, bank);
    dcm_stim_txn t = gen.view.by_pin[gen.last_col_pin];
    expect_report(what, col, bank, 0, STIM_R_NONE);
    expect_flags(what, col, bank, STIM_RES_KNOWN, STIM_RES_KNOWN, bl);
    if (i < 0) return;
    expect_eq({what, ": direction"}, 64'(watch.seen[i].dir), 64'(dir));
    expect_eq({what, ": row"}, 64'(watch.seen[i].row), 64'(row));
    foreach (gen.view.published[j])
    if (gen.view.published[j].col == col && gen.view.published[j].bank == bank)
      t = gen.view.published[j];
    expect_true({what, ": report within 2 cycles of the last beat"},
                watch.seen[i].cycle - t.win_last <= 2 && watch.seen[i].cycle > t.win_last);
  endfunction
endclass

// A legal stream with a command on every cycle across all banks.
class tst_one_cmd_per_clock extends dcm_test;
  function new(string test_name, dcm_vif_t test_vif, int unsigned test_seed);
    super.new(test_name, test_vif, test_seed);
  endfunction

  function void configure();
    start_cfg = stim_cfg(
        1,
        3'(1 + dcm_ctrl_stim::rnd(
            2
        )),
        4'(2 + dcm_ctrl_stim::rnd(
            14
        )),
        4'(1 + dcm_ctrl_stim::rnd(
            15))
    );
  endfunction

  task body();
    int        cycles = 10000;
    bit        bank_done      [TB_BANKS];
    int        missing;
    tst_snap_t s;
    real       rate;
    gen.knobs.cmd_rate = 1000;
    gen.knobs.w_mrs = 1;
    gen.knobs.w_ref = 1;
    gen.knobs.w_prea = 1;
    start();
    gen.start_measure();
    gen.run_random(cycles);
    gen.stop_measure();
    gen.drain(4);
    rate = real'(gen.meas_cmds) / real'(gen.meas_cycles);
    $display("stimulus: commands per clock = %0.3f (target 1), %0d commands in %0d cycles", rate,
             gen.meas_cmds, gen.meas_cycles);
    expect_eq("a command on every cycle", 64'(gen.meas_cmds), 64'(gen.meas_cycles));
    // The monitor's side of the target: every driven command acted on, one per clock.
    $display("commands per clock = %0.3f (target 1), as acted on by the monitor",
             env.commands_per_clock());
    expect_true("monitor took one command per clock", env.commands_per_clock() == 1.0);
    foreach (bank_done[b]) bank_done[b] = 0;
    foreach (watch.seen[i])
      if (watch.seen[i].outcome === 1'b0) bank_done[int'(watch.seen[i].bank)] = 1;
    missing = 0;
    foreach (bank_done[b]) if (!bank_done[b]) missing++;
    expect_eq("banks without a complete transaction", 64'(missing), 64'(0));
    s = watch.now();
    expect_eq("no error class raised", 64'(s.sticky), 64'(0));
    expect_eq("abandoned_count", 64'(s.abandoned), 64'(0));
    expect_eq("completed_count = column commands issued", 64'(s.completed), 64'(gen.n_col_issued));
    expect_true("column commands in the stream", gen.n_col_issued > cycles / 20);
  endtask
endclass

// Fill the queue with long-latency, short bursts, then one more: dropped and
// counted; then stall the reports until the queue is full of finished work.
class tst_queue_overflow extends dcm_test;
  function new(string test_name, dcm_vif_t test_vif, int unsigned test_seed);
    super.new(test_name, test_vif, test_seed);
    start_cfg = stim_cfg(1, 3'd1, 4'd15, 4'd15);
  endfunction

  task body();
    tst_snap_t                s0;
    tst_snap_t                s;
    int                       banks      [$];
    bit        [TB_COL_W-1:0] extra_col;
    int                       extra_bank;
    longint                   extra_pin;
    start();
    for (int i = 0; i < TB_PEND_DEPTH + 1; i++) begin
      int b = i % TB_BANKS;
      if (i < TB_BANKS) gen.act(b, rnd_row());
      banks.push_back(b);
    end
    gen.idle(2);
    s0 = watch.now();
    for (int i = 0; i < TB_PEND_DEPTH + 1; i++) begin
      bit [TB_COL_W-1:0] c = gen.tag();
      gen.col(1'(i % 2), banks[i], c);
      if (i == TB_PEND_DEPTH) begin
        extra_col  = c;
        extra_bank = banks[i];
        extra_pin  = gen.k;
      end
    end
    settle(3);
    s = watch.at(extra_pin + 2);
    expect_eq("overflow pulse in the cycle after the drop", 64'(s.pulse[2]), 64'(1));
    expect_eq("overflow_count after one drop", 64'(watch.now().overflow), 64'(1));
    expect_eq("overflow sticky", 64'(watch.sticky_now(2)), 64'(1));
    expect_eq("occupancy with the queue full", 64'(watch.at(extra_pin + 1).occupancy),
              64'(TB_PEND_DEPTH));
    expect_eq("first error valid", 64'(watch.now().first_valid), 64'(1));
    expect_eq("first error class OVERFLOW", 64'(watch.now().first_class), 64'(2));
    expect_eq("first error bank", 64'(watch.now().first_bank), 64'(extra_bank));
    gen.drain(4);
    s = watch.now();
    expect_eq("overflow pulses", 64'(watch.count_pulses(2, 1)), 64'(1));
    expect_eq("dropped command published nothing", 64'(watch.find(extra_col, extra_bank)), 64'(-1));
    expect_eq("completed after the fill", 64'(s.completed - s0.completed), 64'(TB_PEND_DEPTH));
    // The dropped command's data owns no window.
    expect_eq("orphan data of the dropped command", 64'(s.orphan - s0.orphan), 64'(1));
    // Back-pressure: the first report holds the register, the others stay
    // finished in their slots until the queue is full.
    gen.set_ready(0);
    s0 = watch.now();
    for (int i = 0; i < TB_PEND_DEPTH; i++) gen.col(0, banks[i], gen.tag());
    gen.idle(20);
    gen.col_when_free(1, banks[0], gen.tag());
    gen.idle(20);
    s = watch.now();
    expect_eq("occupancy full of finished work", 64'(s.occupancy), 64'(TB_PEND_DEPTH));
    expect_eq("report held while stalled", 64'(s.valid), 64'(1));
    extra_col = gen.tag();
    gen.col(0, banks[1], extra_col);
    extra_pin = gen.k;
    settle(3);
    expect_eq("overflow pulse behind a stalled consumer", 64'(watch.pulse_at(extra_pin + 2, 2)),
              64'(1));
    expect_eq("overflow_count", 64'(watch.now().overflow), 64'(2));
    gen.idle(20);
    gen.set_ready(1);
    gen.drain(4);
    s = watch.now();
    expect_eq("completed after the stall", 64'(s.completed - s0.completed), 64'(TB_PEND_DEPTH + 1));
    expect_eq("orphan data of the second dropped command", 64'(s.orphan - s0.orphan), 64'(1));
    expect_eq("occupancy after the drain", 64'(s.occupancy), 64'(0));
  endtask
endclass

// Monitor reset released in the middle of traffic, with and without valid
// configuration pins.
class tst_late_attach extends dcm_test;
  function new(string test_name, dcm_vif_t test_vif, int unsigned test_seed);
    super.new(test_name, test_vif, test_seed);
  endfunction

  function void configure();
    start_cfg = stim_cfg(
        1,
        3'(1 + dcm_ctrl_stim::rnd(
            3
        )),
        4'(2 + dcm_ctrl_stim::rnd(
            10
        )),
        4'(1 + dcm_ctrl_stim::rnd(
            10))
    );
  endfunction

  task body();
    tst_snap_t       s0;
    tst_snap_t       s;
    int              unknown_complete;
    int              first_seen;
    bit        [2:0] bl = start_cfg[10:8];
    gen.knobs.cmd_rate = 800;
    gen.knobs.w_pre = 3;
    gen.knobs.w_prea = 0;
    gen.knobs.w_ref = 0;
    gen.knobs.w_mrs = 0;
    gen.knobs.w_mrs_unknown = 0;
    // Case 1, valid configuration pins: the controller opens every bank and
    // runs while the monitor is held in reset.
    gen.set_rst_n(0);
    gen.idle(8);
    for (int b = 0; b < TB_BANKS; b++) gen.act(b, rnd_row());
    gen.run_random(60);
    gen.set_rst_n(1);
    first_seen = watch.seen.size();
    s0 = watch.now();
    gen.run_random(400);
    gen.drain(4);
    s = watch.now();
    expect_eq("no illegal command after a late attach", 64'(s.illegal), 64'(0));
    expect_eq("no orphan data after a late attach", 64'(s.orphan), 64'(0));
    expect_eq("mode CONFIG from valid pins", 64'(s.mode_res), 64'(STIM_RES_CONFIG));
    unknown_complete = 0;
    for (int i = first_seen; i < watch.seen.size(); i++)
      if (watch.seen[i].row_flag === STIM_RES_UNKNOWN && watch.seen[i].outcome === 1'b0) begin
        unknown_complete++;
        expect_eq("UNKNOWN row reported as 0", 64'(watch.seen[i].row), 64'(0));
      end
    expect_true("accesses to UNKNOWN banks completed with row flag UNKNOWN", unknown_complete > 0);
    // PRECHARGE-ALL resynchronises: every bank CLOSED, then KNOWN rows.
    resync_and_check("valid pins", bl, STIM_RES_CONFIG);

    // Case 2, no valid configuration: the mode stays UNKNOWN until a mode
    // write, and every column command is published UNFRAMED.
    gen.set_rst_n(0);
    gen.set_cfg(stim_cfg(0, bl, start_cfg[7:4], start_cfg[3:0]));
    gen.blind_ok = 1;
    gen.idle(4);
    for (int b = 0; b < TB_BANKS; b++) gen.act(b, rnd_row());
    gen.run_random(40);
    gen.set_rst_n(1);
    first_seen = watch.seen.size();
    s0 = watch.now();
    gen.run_random(300);
    gen.drain(4);
    s = watch.now();
    expect_eq("mode UNKNOWN without valid pins", 64'(s.mode_res), 64'(STIM_RES_UNKNOWN));
    expect_eq("no illegal command while UNKNOWN", 64'(s.illegal), 64'(0));
    expect_eq("no orphan judged while the mode is UNKNOWN", 64'(s.orphan), 64'(0));
    expect_true("strobes counted as not judged", s.unjudged > 0);
    expect_true("column commands while UNKNOWN", watch.seen.size() > first_seen);
    for (int i = first_seen; i < watch.seen.size(); i++) begin
      expect_eq("UNFRAMED outcome", 64'(watch.seen[i].outcome), 64'(1));
      expect_eq("UNFRAMED reason", 64'(watch.seen[i].reason), 64'(STIM_R_UNFRAMED));
      expect_eq("UNFRAMED burst flag", 64'(watch.seen[i].bflag), 64'(STIM_RES_UNKNOWN));
      expect_eq("UNFRAMED burst length", 64'(watch.seen[i].bl), 64'(0));
    end
    gen.blind_ok = 0;
    resync_and_check("no valid pins", bl, STIM_RES_KNOWN);
  endtask

  // PRECHARGE-ALL (and a mode write when the mode is not known), then every
  // bank opened and read: every report KNOWN; a read of a bank left closed is
  // CLOSED_BANK, which shows the bank table resynchronised.
  task resync_and_check(string what, bit [2:0] bl, bit [1:0] bflag);
    int                       first;
    int                       probe_bank;
    bit        [TB_COL_W-1:0] probe_col;
    tst_snap_t                s0;
    gen.drain(2);
    gen.prea();
    gen.idle(1);
    if (bflag == STIM_RES_KNOWN) begin
      gen.mrs(0, bl, gen.ctrl_rl, gen.ctrl_wl);
      gen.idle(25);
    end
    s0 = watch.now();
    first = watch.seen.size();
    probe_bank = int'(dcm_ctrl_stim::rnd(TB_BANKS));
    for (int b = 0; b < TB_BANKS; b++) begin
      if (b == probe_bank) continue;
      gen.act(b, rnd_row());
      gen.col_when_free(1'(b % 2), b, gen.tag());
    end
    gen.drain(2);
    for (int i = first; i < watch.seen.size(); i++) begin
      expect_eq({what, ": row KNOWN after PRECHARGE-ALL"}, 64'(watch.seen[i].row_flag),
                64'(STIM_RES_KNOWN));
      expect_eq({what, ": complete after PRECHARGE-ALL"}, 64'(watch.seen[i].outcome), 64'(0));
      expect_eq({what, ": burst flag"}, 64'(watch.seen[i].bflag), 64'(bflag));
    end
    expect_eq({what, ": reports after PRECHARGE-ALL"}, 64'(watch.seen.size() - first),
              64'(TB_BANKS - 1));
    probe_col = gen.tag();
    gen.col(0, probe_bank, probe_col);
    gen.drain(2);
    expect_report({what, ": read of a bank closed by PRECHARGE-ALL"}, probe_col, probe_bank, 1,
                  STIM_R_CLOSED_BANK);
    expect_eq({what, ": one illegal command, the probe"}, 64'(watch.now().illegal - s0.illegal),
              64'(1));
  endtask
endclass

// PRECHARGE-ALL while a burst is on the bus and others wait for theirs.
class tst_precharge_all_mid_burst extends dcm_test;
  function new(string test_name, dcm_vif_t test_vif, int unsigned test_seed);
    super.new(test_name, test_vif, test_seed);
    start_cfg = stim_cfg(1, 3'd4, 4'd6, 4'd5);
  endfunction

  // Strobe cycles owed after pin cycle `pin`.
  function int owed_after(longint pin);
    int n = 0;
    for (longint c = pin + 1; c <= gen.bus_busy_until; c++)
    if (gen.wr_bus.exists(c) || gen.rd_bus.exists(c)) n++;
    return n;
  endfunction

  task body();
    tst_snap_t                  s0;
    tst_snap_t                  s;
    bit          [TB_COL_W-1:0] cols     [3];
    int                         banks    [3];
    dcm_stim_txn                txns     [3];
    dcm_stim_txn                target;
    longint                     prea_pin;
    int                         orphans;
    int                         waiting;
    start();
    for (int round = 0; round < 4; round++) begin
      // Three transactions on three banks. PRECHARGE-ALL comes while the
      // earliest live one is in its data phase (even rounds) or on its last
      // beat (odd rounds); a later one still waits for its window.
      banks[0] = int'(dcm_ctrl_stim::rnd(TB_BANKS));
      banks[1] = other_bank(banks[0]);
      banks[2] = other_bank(banks[1]);
      if (banks[2] == banks[0]) banks[2] = other_bank(banks[1]);
      foreach (banks[i]) gen.act(banks[i], rnd_row());
      for (int i = 0; i < 3; i++) begin
        cols[i] = gen.tag();
        gen.col_when_free(1'((round + i) % 2), banks[i], cols[i]);
      end
      gen.idle(1);
      // The earliest live window that can still take PRECHARGE-ALL where
      // this round wants it.
      target = null;
      foreach (txns[i]) txns[i] = null;
      foreach (gen.view.by_pin[p])
      for (int i = 0; i < 3; i++)
      if (gen.view.by_pin[p].col == cols[i]) txns[i] = gen.view.by_pin[p];
      foreach (txns[i]) begin
        longint at;
        if (target != null || txns[i].life != STIM_LIFE_LIVE) continue;
        if (round % 2 == 0) begin
          at = txns[i].win_first + 1 + longint'(dcm_ctrl_stim::rnd(6));
          if (at < gen.k + 1) at = gen.k + 1;
          if (at <= txns[i].win_last - 1) begin
            target   = txns[i];
            prea_pin = at;
          end
        end else if (txns[i].win_last >= gen.k + 1) begin
          target   = txns[i];
          prea_pin = txns[i].win_last;
        end
      end
      expect_true("a live window to cut", target != null);
      if (target == null) continue;
      while (gen.k + 1 < prea_pin) gen.idle(1);
      s0 = watch.now();
      orphans = owed_after(prea_pin);
      waiting = 0;
      gen.prea();
      gen.drain(4);
      s = watch.now();
      for (int i = 0; i < 3; i++) begin
        if (txns[i] == target && round % 2 == 0)
          expect_report("burst in its data phase", cols[i], banks[i], 1, STIM_R_PRECHARGE_ALL);
        else if (txns[i].win_last <= prea_pin)
          expect_report("burst ended by PRECHARGE-ALL's cycle", cols[i], banks[i], 0, STIM_R_NONE);
        else begin
          waiting++;
          expect_report("burst waiting for its window", cols[i], banks[i], 1, STIM_R_PRECHARGE_ALL);
        end
      end
      expect_true("a transaction waited for its window", waiting > 0);
      expect_eq("later strobes are orphan", 64'(s.orphan - s0.orphan), 64'(orphans));
      expect_eq("no missed beat from an abandoned burst", 64'(s.incomplete - s0.incomplete),
                64'(0));
      expect_eq("PRECHARGE-ALL is legal", 64'(s.illegal - s0.illegal), 64'(0));
      for (int i = 0; i < 3; i++)
      for (int j = 0; j < 3; j++) begin
        int ii = watch.find(cols[i], banks[i]);
        int jj = watch.find(cols[j], banks[j]);
        if (ii >= 0 && jj >= 0 && watch.seen[ii].outcome === 1'b1 && watch.seen[jj].outcome === 1'b1)
          expect_eq("abandoned together: same end stamp", 64'(watch.seen[ii].end_ts),
                    64'(watch.seen[jj].end_ts));
      end
    end
  endtask
endclass

// Data strobes with no pending access: empty queue, after an abandonment, of
// the wrong direction; and strobes that are not judged.
class tst_orphan_data extends dcm_test;
  function new(string test_name, dcm_vif_t test_vif, int unsigned test_seed);
    super.new(test_name, test_vif, test_seed);
    start_cfg = stim_cfg(1, 3'd2, 4'd5, 4'd4);
  endfunction

  task strobe(bit wr, bit rd);
    gen.begin_cycle();
    gen.force_wr = int'(wr);
    gen.force_rd = int'(rd);
    gen.end_cycle();
  endtask

  function void expect_delta(string what, tst_snap_t s0, int orphan, int incomplete, int unjudged);
    tst_snap_t s = watch.now();
    expect_eq({what, ": orphan_data_count"}, 64'(s.orphan - s0.orphan), 64'(orphan));
    expect_eq({what, ": data_incomplete_count"}, 64'(s.incomplete - s0.incomplete),
              64'(incomplete));
    expect_eq({what, ": unjudged_strobe_count"}, 64'(s.unjudged - s0.unjudged), 64'(unjudged));
    expect_eq({what, ": no illegal command"}, 64'(s.illegal - s0.illegal), 64'(0));
  endfunction

  task body();
    tst_snap_t                s0;
    int                       b;
    bit        [TB_COL_W-1:0] c;
    longint                   first_pulse;
    start();
    b = int'(dcm_ctrl_stim::rnd(TB_BANKS));
    gen.act(b, rnd_row());
    gen.idle(2);
    // Empty queue: a write strobe, a read strobe, both at once.
    s0 = watch.now();
    first_pulse = watch.cycle + 1;
    strobe(1, 0);
    gen.idle(1);
    strobe(0, 1);
    strobe(1, 1);
    settle(4);
    expect_delta("empty queue", s0, 3, 0, 0);
    expect_eq("orphan pulses", 64'(watch.count_pulses(1, first_pulse)), 64'(3));
    expect_eq("orphan sticky", 64'(watch.sticky_now(1)), 64'(1));
    // After an abandonment by PRECHARGE of the bank, between the two beats.
    s0 = watch.now();
    c  = gen.tag();
    gen.col_when_free(0, b, c);
    while (gen.k + 1 < gen.last_col_first) gen.idle(1);
    gen.pre(b);
    gen.drain(4);
    expect_report("read precharged between its beats", c, b, 1, STIM_R_PRECHARGE);
    expect_delta("after PRECHARGE", s0, 1, 0, 0);
    // After a missed beat: abandoned DATA_INCOMPLETE, the later beat orphan.
    gen.act(b, rnd_row());
    s0 = watch.now();
    c  = gen.tag();
    gen.col_when_free(1, b, c);
    while (gen.k + 1 < gen.last_col_first) gen.idle(1);
    strobe(0, 0);
    gen.drain(4);
    expect_report("write with a missed first beat", c, b, 1, STIM_R_DATA_INCOMPLETE);
    expect_delta("after a missed beat", s0, 1, 1, 0);
    expect_eq("data incomplete sticky", 64'(watch.sticky_now(3)), 64'(1));
    // Wrong direction: a read window answered with write strobes.
    s0 = watch.now();
    c  = gen.tag();
    gen.col_when_free(0, b, c);
    while (gen.k + 1 < gen.last_col_first) gen.idle(1);
    strobe(1, 0);
    strobe(1, 0);
    gen.drain(4);
    expect_report("read answered by write strobes", c, b, 1, STIM_R_DATA_INCOMPLETE);
    expect_delta("wrong direction", s0, 2, 1, 0);
    // Both strobes in a write window: the write completes, the read strobe
    // is orphan.
    s0 = watch.now();
    c  = gen.tag();
    gen.col_when_free(1, b, c);
    while (gen.k + 1 < gen.last_col_first) gen.idle(1);
    strobe(1, 1);
    strobe(1, 1);
    gen.drain(4);
    expect_report("write with a stray read strobe", c, b, 0, STIM_R_NONE);
    expect_delta("stray strobe beside a beat", s0, 2, 0, 0);
    // Not judged: during a device reset, and in the blind interval after it.
    s0 = watch.now();
    gen.set_dev_reset(1);
    strobe(1, 0);
    gen.set_dev_reset(0);
    gen.idle(4);
    strobe(0, 1);
    gen.idle(40);
    strobe(1, 0);
    settle(4);
    expect_delta("device reset and blind interval", s0, 1, 0, 2);
  endtask
endclass

// A configuration change while the queue is full, and one discarded by a
// mode write.
class tst_cfg_change_queue_full extends dcm_test;
  stim_cfg_t w0 = stim_cfg(1, 3'd1, 4'd15, 4'd14);
  stim_cfg_t w1 = stim_cfg(1, 3'd2, 4'd9, 4'd7);
  stim_cfg_t w2 = stim_cfg(1, 3'd3, 4'd4, 4'd3);
  bit [2:0] m_bl = 3'd1;
  bit [3:0] m_rl = 4'd15;
  bit [3:0] m_wl = 4'd13;

  function new(string test_name, dcm_vif_t test_vif, int unsigned test_seed);
    super.new(test_name, test_vif, test_seed);
    start_cfg = w0;
  endfunction

  function void expect_mode(string what, tst_snap_t s, bit [1:0] res, stim_cfg_t word);
    expect_eq({what, ": mode resolution"}, 64'(s.mode_res), 64'(res));
    expect_eq({what, ": mode fields"}, 64'({s.mode_bl, s.mode_rl, s.mode_wl}), 64'(word[10:0]));
  endfunction

  task body();
    bit          [TB_COL_W-1:0] cols       [$];
    int unsigned                seq_start;
    int                         n_old;
    longint                     last_beat;
    longint                     change_pin;
    int                         full_seen;
    int                         n_new;
    // Banks opened while the monitor is held in reset: UNKNOWN to it, so a
    // mode write is legal while reads to them are live.
    gen.set_rst_n(0);
    gen.idle(8);
    for (int b = 0; b < TB_PEND_DEPTH && b < TB_BANKS; b++) gen.act(b, rnd_row());
    gen.idle(4);
    gen.set_rst_n(1);
    gen.idle(30);
    expect_mode("after reset", watch.now(), STIM_RES_CONFIG, w0);
    // Discarded request: reads live, pins change, a mode write lands in the
    // cycle of the last beat.
    for (int i = 0; i < TB_PEND_DEPTH; i++) gen.col_when_free(0, i % TB_BANKS, gen.tag());
    gen.idle(1);
    last_beat = gen.last_col_last;
    gen.set_cfg(w1);
    while (gen.k + 1 < last_beat) gen.idle(1);
    expect_eq("request waits behind live reads", 64'(watch.now().pending), 64'(1));
    expect_mode("while the request waits", watch.now(), STIM_RES_CONFIG, w0);
    gen.mrs(0, m_bl, m_rl, m_wl);
    gen.idle(30);
    expect_mode("mode write discards the request", watch.now(), STIM_RES_KNOWN, stim_cfg(
                1, m_bl, m_rl, m_wl));
    expect_eq("no request after the discard", 64'(watch.now().pending), 64'(0));
    expect_eq("the mode write was legal", 64'(watch.now().illegal), 64'(0));

    // Queue full of live reads, then the pins change.
    seq_start = gen.view.seq;
    gen.prea();
    for (int b = 0; b < TB_BANKS; b++) gen.act(b, rnd_row());
    for (int i = 0; i < TB_PEND_DEPTH; i++) begin
      cols.push_back(gen.tag());
      gen.col_when_free(0, i % TB_BANKS, cols[i]);
    end
    gen.idle(1);
    expect_eq("queue full", 64'(gen.view.live_count()), 64'(TB_PEND_DEPTH));
    gen.set_cfg(w2);
    change_pin = gen.k + 1;
    full_seen = 0;
    n_new = 0;
    // New commands keep the queue full, framed with the old mode.
    for (int i = 0; i < 40; i++) begin
      gen.begin_cycle();
      if (gen.col_ok(0, i % TB_BANKS)) begin
        gen.put_col(0, i % TB_BANKS, gen.tag());
        n_new++;
      end
      gen.end_cycle();
      if (watch.now().occupancy === TB_OCC_W'(TB_PEND_DEPTH) && watch.cycle > change_pin + 8)
        full_seen++;
    end
    expect_true("the queue stayed full after the change", full_seen > 0);
    expect_true("commands issued while the request waits", n_new > 0);
    expect_eq("request pending while transactions are live", 64'(watch.now().pending), 64'(1));
    expect_mode("old mode in force while live", watch.now(), STIM_RES_KNOWN, stim_cfg(
                1, m_bl, m_rl, m_wl));
    gen.idle(1);
    // Drain: the change applies in the S1 cycle of the last beat.
    last_beat = 0;
    foreach (gen.view.slots[i])
      if (gen.view.slots[i].life == STIM_LIFE_LIVE && gen.view.slots[i].win_last > last_beat)
        last_beat = gen.view.slots[i].win_last;
    while (gen.k < last_beat + 4) gen.idle(1);
    expect_mode("old mode in the cycle of the last beat", watch.at(last_beat + 1), STIM_RES_KNOWN,
                stim_cfg(1, m_bl, m_rl, m_wl));
    expect_mode("new mode from the first cycle with nothing live", watch.at(last_beat + 2),
                STIM_RES_CONFIG, w2);
    gen.drain(4);
    expect_eq("no request once applied", 64'(watch.now().pending), 64'(0));
    n_old = 0;
    foreach (gen.view.published[i])
      if (gen.view.published[i].seq >= seq_start) begin
        n_old++;
        expect_report("issued before the change applied", gen.view.published[i].col,
                      gen.view.published[i].bank, 0, STIM_R_NONE);
        expect_flags("issued before the change applied", gen.view.published[i].col,
                     gen.view.published[i].bank, STIM_RES_KNOWN, STIM_RES_KNOWN, m_bl);
      end
    expect_eq("transactions across the change", 64'(n_old), 64'(TB_PEND_DEPTH + n_new));
    // Later transactions carry the new mode, flag CONFIG.
    cols.delete();
    for (int i = 0; i < 4; i++) begin
      cols.push_back(gen.tag());
      gen.col_when_free(1'(i % 2), i % TB_BANKS, cols[i]);
    end
    gen.drain(4);
    foreach (cols[i]) begin
      expect_report("after the change", cols[i], i % TB_BANKS, 0, STIM_R_NONE);
      expect_flags("after the change", cols[i], i % TB_BANKS, STIM_RES_KNOWN, STIM_RES_CONFIG,
                   w2[10:8]);
    end
  endtask
endclass

// Where the mode comes from: a mode write (KNOWN), the configuration pins
// (CONFIG), or neither (UNFRAMED, flag UNKNOWN).
class tst_mode_sources extends dcm_test;
  function new(string test_name, dcm_vif_t test_vif, int unsigned test_seed);
    super.new(test_name, test_vif, test_seed);
    start_cfg = stim_cfg(0, 3'd2, 4'd5, 4'd4);
  endfunction

  function void expect_mode(string what, bit [1:0] res, stim_cfg_t word);
    tst_snap_t s = watch.now();
    expect_eq({what, ": mode resolution"}, 64'(s.mode_res), 64'(res));
    expect_eq({what, ": mode fields"}, 64'({s.mode_bl, s.mode_rl, s.mode_wl}),
              64'(res == STIM_RES_UNKNOWN ? 11'd0 : word[10:0]));
    expect_eq({what, ": no request pending"}, 64'(s.pending), 64'(0));
  endfunction

  // One read and one write on an open bank; their flags as expected.
  task access (string what, int bank, bit outcome, bit [3:0] reason, bit [1:0] bflag, bit [2:0] bl);
    bit [TB_COL_W-1:0] c[2];
    for (int i = 0; i < 2; i++) begin
      c[i] = gen.tag();
      gen.col_when_free(1'(i), bank, c[i]);
    end
    gen.drain(4);
    for (int i = 0; i < 2; i++) begin
      expect_report(what, c[i], bank, outcome, reason);
      expect_flags(what, c[i], bank, STIM_RES_KNOWN, bflag, bl);
    end
  endtask

  task body();
    stim_cfg_t w1 = stim_cfg(
        1,
        3'(1 + dcm_ctrl_stim::rnd(
            4
        )),
        4'(2 + dcm_ctrl_stim::rnd(
            14
        )),
        4'(1 + dcm_ctrl_stim::rnd(
            15))
    );
    stim_cfg_t wm = stim_cfg(
        1,
        3'(1 + dcm_ctrl_stim::rnd(
            4
        )),
        4'(2 + dcm_ctrl_stim::rnd(
            14
        )),
        4'(1 + dcm_ctrl_stim::rnd(
            15))
    );
    stim_cfg_t w3 = stim_cfg(1, 3'd3, 4'd7, 4'd2);
    int b = int'(dcm_ctrl_stim::rnd(TB_BANKS));
    start();
    expect_mode("no valid pins, no mode write", STIM_RES_UNKNOWN, 0);
    // Neither source: UNFRAMED.
    gen.act(b, rnd_row());
    gen.blind_ok = 1;
    access ("neither source", b, 1, STIM_R_UNFRAMED, STIM_RES_UNKNOWN, 3'd0);
    gen.blind_ok = 0;
    // Configuration pins: CONFIG once applied (the queue is idle).
    gen.set_cfg(w1);
    gen.idle(10);
    expect_mode("valid pins", STIM_RES_CONFIG, w1);
    gen.idle(25);
    access ("configuration pins", b, 0, STIM_R_NONE, STIM_RES_CONFIG, w1[10:8]);
    // A mode write: KNOWN.
    gen.resync(wm[10:8], wm[7:4], wm[3:0]);
    expect_mode("mode write", STIM_RES_KNOWN, wm);
    gen.act(b, rnd_row());
    access ("mode write", b, 0, STIM_R_NONE, STIM_RES_KNOWN, wm[10:8]);
    // Pins made invalid leave a KNOWN mode alone.
    gen.set_cfg(stim_cfg(0, w1[10:8], w1[7:4], w1[3:0]));
    gen.idle(10);
    expect_mode("invalid pins over a KNOWN mode", STIM_RES_KNOWN, wm);
    // A mode write to another register changes nothing tracked.
    gen.drain(2);
    gen.prea();
    gen.mrs(1 + int'(dcm_ctrl_stim::rnd((1 << TB_BA_W) - 1)), 3'd7, 4'd0, 4'd0);
    gen.idle(4);
    expect_mode("mode write to another register", STIM_RES_KNOWN, wm);
    // Valid pins again: CONFIG; then a reserved field counts as invalid and
    // makes the CONFIG mode UNKNOWN.
    gen.set_cfg(w3);
    gen.idle(10);
    expect_mode("valid pins over a KNOWN mode", STIM_RES_CONFIG, w3);
    gen.set_cfg(stim_cfg(1, 3'd6, 4'd7, 4'd2));
    gen.idle(10);
    expect_mode("reserved field in the pins", STIM_RES_UNKNOWN, 0);
    // The device reset takes the mode from the pins: valid, then not.
    gen.set_cfg(w1);
    gen.idle(10);
    gen.mrs(0, wm[10:8], wm[7:4], wm[3:0]);
    gen.idle(3);
    expect_mode("mode write over CONFIG", STIM_RES_KNOWN, wm);
    gen.set_dev_reset(1);
    gen.idle(2);
    gen.set_dev_reset(0);
    gen.idle(3);
    expect_mode("device reset with valid pins", STIM_RES_CONFIG, w1);
    gen.set_cfg(stim_cfg(0, w1[10:8], w1[7:4], w1[3:0]));
    gen.idle(10);
    gen.mrs(0, wm[10:8], wm[7:4], wm[3:0]);
    gen.idle(3);
    gen.set_dev_reset(1);
    gen.idle(2);
    gen.set_dev_reset(0);
    gen.idle(3);
    expect_mode("device reset without valid pins", STIM_RES_UNKNOWN, 0);
    // Back to a framed mode for the end of the test.
    gen.mrs(0, wm[10:8], wm[7:4], wm[3:0]);
    gen.idle(25);
    gen.act(b, rnd_row());
    access ("after the device reset", b, 0, STIM_R_NONE, STIM_RES_KNOWN, wm[10:8]);
  endtask
endclass

// Every illegal row of the legality table, each checked on the pins.
class tst_illegal_rows extends dcm_test;
  bit [2:0] bl = 3'd2;
  bit [3:0] rl = 4'd8;
  bit [3:0] wl = 4'd6;
  bit [1:0] bflag = STIM_RES_CONFIG;  // where the mode in force came from

  function new(string test_name, dcm_vif_t test_vif, int unsigned test_seed);
    super.new(test_name, test_vif, test_seed);
    start_cfg = stim_cfg(1, 3'd2, 4'd8, 4'd6);
  endfunction

  function void expect_counts(string what, tst_snap_t s0, int illegal, int overflow);
    tst_snap_t s = watch.now();
    expect_eq({what, ": illegal_cmd_count"}, 64'(s.illegal - s0.illegal), 64'(illegal));
    expect_eq({what, ": overflow_count"}, 64'(s.overflow - s0.overflow), 64'(overflow));
  endfunction

  // Next read of the bank (after opening it if asked) shows its row flag.
  task expect_row_flag(string what, int bank, bit [1:0] row_flag);
    bit [TB_COL_W-1:0] c = gen.tag();
    gen.col_when_free(0, bank, c);
    gen.drain(2);
    expect_report(what, c, bank, 0, STIM_R_NONE);
    expect_flags(what, c, bank, row_flag, bflag, bl);
  endtask

  task body();
    tst_snap_t                s0;
    int                       b;
    int                       b2;
    bit        [TB_COL_W-1:0] c          [3];
    longint                   first_beat;
    gen.knobs.cmd_rate = 0;
    start();
    b  = int'(dcm_ctrl_stim::rnd(TB_BANKS));
    b2 = other_bank(b);
    // PRECHARGE with two accesses outstanding: both abandoned, legal.
    gen.act(b, rnd_row());
    s0 = watch.now();
    for (int i = 0; i < 2; i++) begin
      c[i] = gen.tag();
      gen.col_when_free(1'(i), b, c[i]);
    end
    gen.pre(b);
    gen.drain(4);
    for (int i = 0; i < 2; i++)
      expect_report("PRECHARGE with two outstanding", c[i], b, 1, STIM_R_PRECHARGE);
    expect_counts("PRECHARGE with two outstanding", s0, 0, 0);
    // Access to a closed bank.
    s0   = watch.now();
    c[0] = gen.tag();
    gen.col(0, b, c[0]);
    c[1] = gen.tag();
    gen.idle(12);
    gen.col(1, b, c[1]);
    gen.drain(4);
    expect_report("READ of a closed bank", c[0], b, 1, STIM_R_CLOSED_BANK);
    expect_report("WRITE of a closed bank", c[1], b, 1, STIM_R_CLOSED_BANK);
    expect_counts("access to a closed bank", s0, 2, 0);
    expect_eq("illegal sticky", 64'(watch.sticky_now(0)), 64'(1));
    // ACTIVATE of an open bank with a live access: abandoned, bank UNKNOWN.
    gen.act(b, rnd_row());
    s0   = watch.now();
    c[0] = gen.tag();
    gen.col_when_free(0, b, c[0]);
    gen.act(b, rnd_row());
    gen.drain(4);
    expect_report("ACTIVATE of an open bank", c[0], b, 1, STIM_R_ILLEGAL_CMD);
    expect_counts("ACTIVATE of an open bank", s0, 1, 0);
    expect_row_flag("bank UNKNOWN after ACTIVATE of an open bank", b, STIM_RES_UNKNOWN);
    // REFRESH with banks open: their live accesses abandoned, those banks
    // UNKNOWN; a closed bank stays CLOSED.
    gen.prea();
    gen.act(b, rnd_row());
    s0   = watch.now();
    c[0] = gen.tag();
    gen.col_when_free(1, b, c[0]);
    gen.refresh();
    gen.drain(4);
    expect_report("REFRESH with a bank open", c[0], b, 1, STIM_R_ILLEGAL_CMD);
    expect_counts("REFRESH with a bank open", s0, 1, 0);
    expect_row_flag("bank UNKNOWN after REFRESH", b, STIM_RES_UNKNOWN);
    s0   = watch.now();
    c[0] = gen.tag();
    gen.col(0, b2, c[0]);
    gen.drain(4);
    expect_report("bank closed before REFRESH stays CLOSED", c[0], b2, 1, STIM_R_CLOSED_BANK);
    // Legal REFRESH with every bank closed.
    gen.prea();
    s0 = watch.now();
    gen.refresh();
    gen.idle(4);
    expect_counts("REFRESH with every bank closed", s0, 0, 0);
    // MODE_WRITE with a bank open: illegal, live abandoned, mode UNKNOWN.
    gen.act(b, rnd_row());
    s0   = watch.now();
    c[0] = gen.tag();
    gen.col_when_free(0, b, c[0]);
    gen.mrs(0, bl, rl, wl);
    gen.drain(4);
    expect_report("MODE_WRITE with a bank open", c[0], b, 1, STIM_R_ILLEGAL_CMD);
    expect_counts("MODE_WRITE with a bank open", s0, 1, 0);
    expect_eq("mode UNKNOWN after an illegal mode write", 64'(watch.now().mode_res),
              64'(STIM_RES_UNKNOWN));
    // UNFRAMED while UNKNOWN, then the pins give the mode back once a change
    // is seen; here a legal mode write does it.
    c[0] = gen.tag();
    gen.blind_ok = 1;
    gen.col_when_free(1, b, c[0]);
    gen.blind_ok = 0;
    gen.drain(4);
    expect_report("column command while the mode is UNKNOWN", c[0], b, 1, STIM_R_UNFRAMED);
    gen.resync(bl, rl, wl);
    bflag = STIM_RES_KNOWN;
    // MODE_WRITE with a live access on an UNKNOWN bank: illegal.
    gen.act(b, rnd_row());
    gen.act(b, rnd_row());  // illegal: makes b UNKNOWN
    settle(3);
    s0   = watch.now();
    c[0] = gen.tag();
    gen.col_when_free(0, b, c[0]);
    gen.mrs(1 + int'(dcm_ctrl_stim::rnd((1 << TB_BA_W) - 1)), bl, rl, wl);
    gen.drain(4);
    expect_report("MODE_WRITE with a live access", c[0], b, 1, STIM_R_ILLEGAL_CMD);
    expect_counts("MODE_WRITE with a live access", s0, 1, 0);
    expect_eq("mode UNKNOWN after a mode write with live work", 64'(watch.now().mode_res),
              64'(STIM_RES_UNKNOWN));
    // MODE_WRITE of register 0 with each kind of reserved field.
    for (int i = 0; i < 3; i++) begin
      gen.resync(bl, rl, wl);
      s0 = watch.now();
      case (i)
        0: gen.mrs(0, 3'd5 + 3'(dcm_ctrl_stim::rnd(3)), rl, wl);
        1: gen.mrs(0, bl, 4'(dcm_ctrl_stim::rnd(2)), wl);
        default: gen.mrs(0, bl, rl, 4'd0);
      endcase
      gen.idle(4);
      expect_counts("MODE_WRITE with a reserved field", s0, 1, 0);
      expect_eq("mode UNKNOWN after a reserved field", 64'(watch.now().mode_res),
                64'(STIM_RES_UNKNOWN));
    end
    gen.resync(bl, rl, wl);
    // Reserved pattern: all live abandoned, every bank UNKNOWN.
    gen.act(b, rnd_row());
    s0   = watch.now();
    c[0] = gen.tag();
    gen.col_when_free(0, b, c[0]);
    gen.reserved();
    gen.drain(4);
    expect_report("reserved pattern", c[0], b, 1, STIM_R_ILLEGAL_CMD);
    expect_counts("reserved pattern", s0, 1, 0);
    expect_row_flag("bank UNKNOWN after a reserved pattern", b, STIM_RES_UNKNOWN);
    s0   = watch.now();
    c[0] = gen.tag();
    gen.col(1, b2, c[0]);
    gen.drain(4);
    expect_report("closed bank UNKNOWN after a reserved pattern", c[0], b2, 0, STIM_R_NONE);
    expect_counts("access to an UNKNOWN bank", s0, 0, 0);
    // Window overlap: DATA_CONFLICT, illegal.
    gen.prea();
    gen.act(b, rnd_row());
    s0   = watch.now();
    c[0] = gen.tag();
    gen.col_when_free(0, b, c[0]);
    c[1] = gen.tag();
    gen.col(0, b, c[1], 0);
    gen.drain(4);
    expect_report("first of two overlapping windows", c[0], b, 0, STIM_R_NONE);
    expect_report("window overlapping a live one", c[1], b, 1, STIM_R_DATA_CONFLICT);
    expect_counts("window overlap", s0, 1, 0);
    // Overflow together with a closed bank and with a conflict.
    gen.set_ready(0);
    s0 = watch.now();
    for (int i = 0; i <= TB_PEND_DEPTH; i++) begin
      gen.col_when_free(0, b, gen.tag());
      gen.idle(2);
    end
    gen.col(0, b2, gen.tag());
    gen.idle(4);
    expect_counts("closed bank with no free slot", s0, 1, 1);
    gen.set_ready(1);
    gen.drain(4);
    // The stalled report register holds the first, the slots the others; the
    // last one is still live when a command overlapping it comes.
    gen.set_ready(0);
    s0 = watch.now();
    for (int i = 0; i <= TB_PEND_DEPTH; i++) gen.col_when_free(0, b, gen.tag());
    gen.col(0, b, gen.tag(), 0);
    gen.idle(4);
    expect_counts("conflict with no free slot", s0, 1, 1);
    gen.set_ready(1);
    gen.drain(4);
    // Device reset mid-burst: live abandoned DEVICE_RESET, banks CLOSED.
    gen.prea();
    gen.act(b, rnd_row());
    gen.act(b2, rnd_row());
    settle(3);
    s0   = watch.now();
    c[0] = gen.tag();
    gen.col_when_free(0, b, c[0]);
    c[1] = gen.tag();
    gen.col_when_free(1, b2, c[1]);
    first_beat = gen.last_col_first;
    c[2] = gen.tag();
    gen.col_when_free(0, b, c[2]);
    while (gen.k + 1 < first_beat + 1) gen.idle(1);
    gen.set_dev_reset(1);
    gen.idle(2);
    gen.set_dev_reset(0);
    gen.drain(4);
    expect_report("burst done before the device reset", c[0], b, 0, STIM_R_NONE);
    expect_report("device reset mid-burst", c[1], b2, 1, STIM_R_DEVICE_RESET);
    expect_report("device reset before the window", c[2], b, 1, STIM_R_DEVICE_RESET);
    expect_counts("device reset", s0, 0, 0);
    c[0] = gen.tag();
    gen.col(0, b, c[0]);
    gen.drain(4);
    expect_report("bank CLOSED after a device reset", c[0], b, 1, STIM_R_CLOSED_BANK);
  endtask
endclass

// Mixed legal and illegal traffic with resets and configuration changes in
// operation.
class tst_random_mixed extends dcm_test;
  function new(string test_name, dcm_vif_t test_vif, int unsigned test_seed);
    super.new(test_name, test_vif, test_seed);
  endfunction

  function void configure();
    start_cfg = dcm_ctrl_stim::chance(
        700
    ) ? stim_cfg(
        1,
        3'(1 + dcm_ctrl_stim::rnd(
            4
        )),
        4'(2 + dcm_ctrl_stim::rnd(
            14
        )),
        4'(1 + dcm_ctrl_stim::rnd(
            15))
    ) : stim_cfg(
        0, 3'd0, 4'd0, 4'd0
    );
  endfunction

  task body();
    int complete = 0;
    int abandoned = 0;
    gen.knobs.cmd_rate = 600 + dcm_ctrl_stim::rnd(400);
    gen.knobs.set_illegal(4 + dcm_ctrl_stim::rnd(8));
    gen.knobs.p_dev_reset = 1;
    gen.knobs.p_mon_reset = 1;
    gen.knobs.p_cfg_change = 3;
    gen.knobs.p_cfg_glitch = 200;
    gen.knobs.p_ready_low = 15;
    gen.knobs.p_clear = 2;
    gen.knobs.p_mode_change = 5;
    // Column commands go on while the monitor's mode is UNKNOWN: UNFRAMED.
    gen.blind_ok = 1;
    gen.knobs.p_blind_col = 50;
    start(10, 0);
    gen.run_random(40000);
    gen.knobs.set_illegal(0);
    gen.knobs.p_dev_reset  = 0;
    gen.knobs.p_mon_reset  = 0;
    gen.knobs.p_cfg_change = 0;
    gen.knobs.p_ready_low  = 0;
    gen.run_random(200);
    foreach (watch.seen[i])
      if (watch.seen[i].outcome === 1'b0) complete++;
      else abandoned++;
    expect_true("complete transactions", complete > 0);
    expect_true("abandoned transactions", abandoned > 0);
    expect_true("illegal commands raised", watch.pulse_count[0] > 0);
  endtask
endclass

// One-cycle monitor resets with the configuration pins changing during and
// right after them, the first at the very first edge with every unreset flop
// at its power-up value. After each, the mode is UNKNOWN until the filter
// accepts a word and then takes it by the normal rule, cycle by cycle as the
// specification's table "After a monitor reset" gives it; the model checks
// every output throughout.
class tst_reset_cfg_change extends dcm_test;
  localparam int ROUNDS = 16;
  stim_cfg_t   cfg_log[longint];  // normalised pins, by pin cycle
  int unsigned n_tables;
  int unsigned n_late_k;
  int unsigned n_invalid_w;
  int unsigned n_cycle0_change;
  int unsigned n_long_reset;

  function new(string test_name, dcm_vif_t test_vif, int unsigned test_seed);
    super.new(test_name, test_vif, test_seed);
    one_edge_power_up = 1;
    watchdog_cycles = 400000;
    n_tables = 0;
    n_late_k = 0;
    n_invalid_w = 0;
    n_cycle0_change = 0;
    n_long_reset = 0;
  endfunction

  function void configure();
    start_cfg = gen_word();
  endfunction

  // A configuration word: mostly valid, sometimes cfg_valid low or with a
  // reserved field.
  static function stim_cfg_t gen_word();
    int unsigned pick = dcm_ctrl_stim::rnd(100);
    stim_cfg_t   word;
    word = stim_cfg(
        1,
        3'(1 + dcm_ctrl_stim::rnd(
            4
        )),
        4'(2 + dcm_ctrl_stim::rnd(
            14
        )),
        4'(1 + dcm_ctrl_stim::rnd(
            15))
    );
    if (pick < 10) word[11] = 0;
    else if (pick < 20) word[10:8] = 3'(5 + dcm_ctrl_stim::rnd(3));
    else if (pick < 25) word[7:4] = 4'(dcm_ctrl_stim::rnd(2));
    return word;
  endfunction

  // One pin cycle of random traffic with the given rst_n and pins.
  task step(bit rst_n, stim_cfg_t word);
    if (gen.cur.rst_n != rst_n) gen.set_rst_n(rst_n);
    if (gen.cur.cfg != word) gen.set_cfg(word);
    gen.step_random();
    cfg_log[gen.k] = stim_cfg_norm(gen.last.cfg);
  endtask

  // The specification's table after a monitor reset whose last cycle is pin
  // cycle p0, on the pins as the watcher saw them.
  function void check_table(longint p0);
    longint    k;
    stim_cfg_t w;
    k = 1;
    while (cfg_log[p0+k] != cfg_log[p0+k-1]) k++;
    w = cfg_log[p0+k];
    n_tables++;
    if (k > 1) n_late_k++;
    if (!w[11]) n_invalid_w++;
    $display("[%0d] reset ending in pin cycle %0d: k = %0d, word 0x%03h", gen.k, p0, k, w);
    for (longint c = 1; c <= k + 3; c++) begin
      tst_snap_t snap = watch.at(p0 + c);
      expect_eq($sformatf("mode UNKNOWN in cycle %0d after reset", c), 64'(snap.mode_res),
                64'(STIM_RES_UNKNOWN));
      expect_eq($sformatf("mode fields 0 in cycle %0d after reset", c), 64'({
                snap.mode_bl, snap.mode_rl, snap.mode_wl}), 64'(0));
      expect_eq($sformatf("cfg_change_pending in cycle %0d after reset", c), 64'(snap.pending),
                64'(c == k + 3 ? w[11] : 1'b0));
    end
    begin
      tst_snap_t snap = watch.at(p0 + k + 4);
      expect_eq("mode in cycle k+4 after reset", 64'(snap.mode_res),
                64'(w[11] ? STIM_RES_CONFIG : STIM_RES_UNKNOWN));
      expect_eq("mode fields in cycle k+4 after reset", 64'({
                snap.mode_bl, snap.mode_rl, snap.mode_wl}), 64'(w[11] ? w[10:0] : 11'd0));
      expect_eq("nothing pending in cycle k+4 after reset", 64'(snap.pending), 64'(0));
    end
  endfunction

  task body();
    longint    p0;
    stim_cfg_t word;
    gen.knobs.cmd_rate = 700;
    // The table holds with no mode write and no device reset after the reset.
    gen.knobs.w_mrs = 0;
    gen.knobs.w_mrs_unknown = 0;
    gen.knobs.p_mode_change = 0;
    gen.blind_ok = 1;
    gen.knobs.p_blind_col = 300;
    cfg_log[0] = stim_cfg_norm(start_cfg);
    cfg_log[1] = stim_cfg_norm(start_cfg);
    // Power-up: the reset was sampled at the first edge only; the pins change
    // a few times from pin cycle 2 on, then hold.
    p0 = 0;
    word = start_cfg;
    repeat (int'(dcm_ctrl_stim::rnd(
        5
    ))) begin
      if (dcm_ctrl_stim::chance(700)) word = gen_word();
      step(1, word);
    end
    repeat (10) step(1, word);
    check_table(p0);
    for (int round = 0; round < ROUNDS; round++) begin
      int reset_len;
      int changes;
      // Traffic under the mode in force.
      repeat (60 + int'(dcm_ctrl_stim::rnd(120))) step(1, word);
      // The reset: one cycle mostly; the pins may change in any of its
      // cycles, in the cycle before it and in each cycle after it.
      reset_len = dcm_ctrl_stim::chance(750) ? 1 : 2 + int'(dcm_ctrl_stim::rnd(3));
      if (reset_len > 1) n_long_reset++;
      if (dcm_ctrl_stim::chance(300)) word = gen_word();
      step(1, word);
      for (int i = 0; i < reset_len; i++) begin
        if (dcm_ctrl_stim::chance(500)) begin
          word = gen_word();
          if (i == reset_len - 1) n_cycle0_change++;
        end
        step(0, word);
      end
      p0 = gen.k;
      changes = int'(dcm_ctrl_stim::rnd(5));
      for (int i = 0; i < changes; i++) begin
        if (dcm_ctrl_stim::chance(700)) word = gen_word();
        step(1, word);
      end
      repeat (10) step(1, word);
      check_table(p0);
    end
    // The last word valid, so the end of the test sees framed traffic.
    word = stim_cfg(1, 3'd2, 4'd6, 4'd5);
    repeat (200) step(1, word);
    gen.drain(4);
    $display(
        "tables checked %0d: %0d with k > 1, %0d with the invalid word, %0d with a change in the last reset cycle, %0d resets longer than one cycle",
        n_tables, n_late_k, n_invalid_w, n_cycle0_change, n_long_reset);
    expect_true("a reset with the pins changing after it", n_late_k > 0);
    expect_true("a reset with the pins in the last reset cycle changed", n_cycle0_change > 0);
  endtask
endclass

// Fault injected into the bank table: the second route must catch it.
class tst_consistency_fault extends dcm_test;
  function new(string test_name, dcm_vif_t test_vif, int unsigned test_seed);
    super.new(test_name, test_vif, test_seed);
    start_cfg = stim_cfg(1, 3'd1, 4'd15, 4'd12);
    compare_reports = 0;
    needs_latency = 0;
  endfunction

  task body();
    tst_snap_t s;
    int        b;
    start();
    b = int'(dcm_ctrl_stim::rnd(TB_BANKS));
    gen.act(b, rnd_row());
    gen.col_when_free(0, b, gen.tag());
    gen.idle(3);
    s = watch.now();
    expect_eq("no divergence before the fault", 64'(s.consistency_err), 64'(0));
    expect_eq("live access on the bank", 64'(s.occupancy), 64'(1));
    env.set_compare(0);
    inject_fault(tst_bank_mask_t'(1) << b, '0);
    gen.idle(4);
    s = watch.now();
    expect_eq("consistency_err after the fault", 64'(s.consistency_err), 64'(1));
    expect_eq("divergence sticky", 64'(s.sticky[4]), 64'(1));
    expect_true("divergence counted", s.divergence > 0 && s.divergence !== 'x);
    expect_eq("consistency_bank is the forced bank", 64'(s.consistency_bank), 64'(b));
    expect_true("divergence pulsed", watch.pulse_count[4] > 0);
    expect_eq("first error: DIVERGENCE", 64'(s.first_class), 64'(4));
    expect_eq("first error bank", 64'(s.first_bank), 64'(b));
    // The environment resumes from a monitor reset.
    gen.drain(4);
    env.set_compare(1);
    gen.monitor_reset(10);
    gen.idle(30);
    expect_eq("consistency_err cleared by the reset", 64'(watch.now().consistency_err), 64'(0));
    gen.knobs.cmd_rate = 800;
    gen.run_random(600);
  endtask
endclass

// Faults forced into two banks' entries of the bank table at once, each bank
// with a live access: consistency_bank and the first-error bank are the lower
// of the two. The model takes the same faults, so every output stays compared.
class tst_consistency_fault_two_banks extends dcm_test;
  localparam int ROUNDS = 8;

  function new(string test_name, dcm_vif_t test_vif, int unsigned test_seed);
    super.new(test_name, test_vif, test_seed);
    start_cfg = stim_cfg(1, 3'd1, 4'd15, 4'd12);
  endfunction

  // The fault of one bank: CLOSED, or its row inverted while it stays OPEN.
  function void add_fault(int bank, bit row_fault, ref tst_bank_mask_t closed_mask,
                          ref tst_bank_mask_t row_mask);
    if (row_fault) row_mask[bank] = 1;
    else closed_mask[bank] = 1;
  endfunction

  static function string fault_name(bit row_fault);
    string name;
    name = row_fault ? "row" : "CLOSED";
    return name;
  endfunction

  task body();
    tst_snap_t      s;
    tst_snap_t      s0;
    tst_bank_mask_t closed_mask;
    tst_bank_mask_t row_mask;
    int             low;
    int             high;
    int             first;
    bit             low_row;
    bit             high_row;
    start();
    for (int round = 0; round < ROUNDS; round++) begin
      // Kinds: both CLOSED, both rows, one of each, then the higher bank
      // faulted two cycles before the lower one.
      int kind = round % 4;
      low = int'(dcm_ctrl_stim::rnd(TB_BANKS - 1));
      high = low + 1 + int'(dcm_ctrl_stim::rnd(TB_BANKS - 1 - low));
      low_row = kind == 1 || (kind >= 2 && dcm_ctrl_stim::rnd(2) != 0);
      high_row = kind == 1 || (kind == 2 && !low_row) || (kind == 3 && dcm_ctrl_stim::rnd(2) != 0);
      gen.act(low, rnd_row());
      gen.act(high, rnd_row());
      gen.col_when_free(1'(dcm_ctrl_stim::rnd(2)), low, gen.tag());
      gen.col_when_free(1'(dcm_ctrl_stim::rnd(2)), high, gen.tag());
      gen.pulse_clear();
      gen.idle(3);
      s0 = watch.now();
      expect_eq("no divergence before the fault", 64'(s0.consistency_err), 64'(0));
      expect_eq("no error captured before the fault", 64'(s0.first_valid), 64'(0));
      expect_eq("two live accesses", 64'(s0.occupancy), 64'(2));
      expect_eq("two live accesses in the stimulus view", 64'(gen.view.live_count()), 64'(2));
      closed_mask = '0;
      row_mask = '0;
      if (kind == 3) begin
        add_fault(high, high_row, closed_mask, row_mask);
        inject_fault(closed_mask, row_mask);
        gen.idle(2);
        closed_mask = '0;
        row_mask = '0;
        add_fault(low, low_row, closed_mask, row_mask);
        first = high;
      end else begin
        add_fault(low, low_row, closed_mask, row_mask);
        add_fault(high, high_row, closed_mask, row_mask);
        first = low;
      end
      inject_fault(closed_mask, row_mask);
      gen.idle(3);
      s = watch.now();
      $display("[%0d] round %0d: banks %0d (%s) and %0d (%s), %s, consistency_bank %0d", gen.k,
               round, low, fault_name(low_row), high, fault_name(high_row),
               kind == 3 ? "higher first" : "at once", s.consistency_bank);
      expect_eq("consistency_err after the fault", 64'(s.consistency_err), 64'(1));
      expect_eq("divergence sticky", 64'(s.sticky[4]), 64'(1));
      expect_true("divergence counted", s.divergence > 0 && s.divergence !== 'x);
      expect_eq(
          kind == 3 ? "consistency_bank is the bank of the first divergent cycle" :
                    "consistency_bank is the lower of the two",
          64'(s.consistency_bank), 64'(first));
      expect_eq("first error: DIVERGENCE", 64'(s.first_class), 64'(4));
      expect_eq("first error bank", 64'(s.first_bank), 64'(first));
      expect_eq("both accesses still live", 64'(gen.view.live_count()), 64'(2));
      // The data phases finish; a precharge-all rebuilds every bank.
      gen.drain(2);
      gen.prea();
      gen.idle(2);
    end
    gen.pulse_clear();
    gen.idle(2);
    gen.knobs.cmd_rate = 800;
    gen.run_random(600);
    gen.drain(4);
    expect_eq("no divergence after the last precharge-all", 64'(watch.now().consistency_err),
              64'(0));
  endtask
endclass

// A row mismatch forced on an OPEN bank: a live access with a known row to
// that bank diverges, while a lower bank's live access does not. A live access
// with an UNKNOWN row agrees with any row of an OPEN bank, and diverges only
// once its bank reads CLOSED.
class tst_consistency_fault_open_row extends dcm_test;
  function new(string test_name, dcm_vif_t test_vif, int unsigned test_seed);
    super.new(test_name, test_vif, test_seed);
    start_cfg = stim_cfg(1, 3'd1, 4'd15, 4'd12);
  endfunction

  task body();
    tst_snap_t s;
    int        b;
    int        lower;
    start();
    b = 1 + int'(dcm_ctrl_stim::rnd(TB_BANKS - 1));
    lower = int'(dcm_ctrl_stim::rnd(b));
    gen.act(lower, rnd_row());
    gen.act(b, rnd_row());
    gen.col_when_free(1'(dcm_ctrl_stim::rnd(2)), lower, gen.tag());
    gen.col_when_free(1'(dcm_ctrl_stim::rnd(2)), b, gen.tag());
    gen.idle(3);
    s = watch.now();
    expect_eq("no divergence before the fault", 64'(s.consistency_err), 64'(0));
    expect_eq("two live accesses", 64'(s.occupancy), 64'(2));
    inject_fault('0, tst_bank_mask_t'(1) << b);
    gen.idle(3);
    s = watch.now();
    $display("[%0d] row of OPEN bank %0d inverted, live access on bank %0d: consistency_bank %0d",
             gen.k, b, lower, s.consistency_bank);
    expect_eq("consistency_err after the row fault", 64'(s.consistency_err), 64'(1));
    expect_true("divergence counted", s.divergence > 0 && s.divergence !== 'x);
    expect_eq("consistency_bank is the bank with the other row", 64'(s.consistency_bank), 64'(b));
    expect_eq("first error: DIVERGENCE", 64'(s.first_class), 64'(4));
    expect_eq("first error bank", 64'(s.first_bank), 64'(b));
    gen.drain(2);
    gen.prea();
    gen.idle(2);
    // An access to an UNKNOWN bank (after a reserved pattern) carries an
    // UNKNOWN row; an ACTIVATE then opens the bank under it.
    gen.act(b, rnd_row());
    gen.idle(1);
    gen.reserved();
    gen.idle(1);
    gen.pulse_clear();
    gen.idle(2);
    gen.col_when_free(0, b, gen.tag());
    gen.act(b, rnd_row());
    gen.idle(3);
    s = watch.now();
    expect_eq("no error before the faults", 64'(s.sticky), 64'(0));
    expect_eq("one live access", 64'(s.occupancy), 64'(1));
    inject_fault('0, tst_bank_mask_t'(1) << b);
    gen.idle(3);
    s = watch.now();
    expect_eq("an UNKNOWN row agrees with any row of an OPEN bank", 64'(s.consistency_err), 64'(0));
    expect_eq("no divergence counted", 64'(s.divergence), 64'(0));
    inject_fault(tst_bank_mask_t'(1) << b, '0);
    gen.idle(3);
    s = watch.now();
    expect_eq("an UNKNOWN row on a CLOSED bank diverges", 64'(s.consistency_err), 64'(1));
    expect_eq("consistency_bank", 64'(s.consistency_bank), 64'(b));
    gen.drain(2);
    gen.prea();
    gen.pulse_clear();
    gen.idle(2);
    gen.knobs.cmd_rate = 800;
    gen.run_random(600);
    gen.drain(4);
    expect_eq("no divergence after the precharge-all", 64'(watch.now().consistency_err), 64'(0));
  endtask
endclass

// Long legal traffic: the second route never disagrees, and nothing else is
// raised either.
class tst_consistency_quiet extends dcm_test;
  function new(string test_name, dcm_vif_t test_vif, int unsigned test_seed);
    super.new(test_name, test_vif, test_seed);
  endfunction

  function void configure();
    start_cfg = stim_cfg(
        1,
        3'(1 + dcm_ctrl_stim::rnd(
            4
        )),
        4'(2 + dcm_ctrl_stim::rnd(
            14
        )),
        4'(1 + dcm_ctrl_stim::rnd(
            15))
    );
  endfunction

  task body();
    tst_snap_t s;
    gen.knobs.cmd_rate = 800;
    gen.knobs.p_cfg_change = 2;
    gen.knobs.p_cfg_glitch = 300;
    gen.knobs.p_ready_low = 10;
    gen.knobs.p_mode_change = 3;
    start();
    gen.run_random(30000);
    gen.knobs.p_cfg_change = 0;
    gen.knobs.p_ready_low  = 0;
    gen.set_ready(1);
    gen.drain(4);
    s = watch.now();
    expect_eq("consistency_err never raised", 64'(s.consistency_err), 64'(0));
    expect_eq("divergence_count", 64'(s.divergence), 64'(0));
    expect_eq("no error class raised by legal traffic", 64'(s.sticky), 64'(0));
    expect_eq("no divergence pulse", 64'(watch.pulse_count[4]), 64'(0));
    expect_true("complete transactions", s.completed > 100);
  endtask
endclass

// A read on every cycle to one bank, one data cycle each, with one strobe
// missing. The missed beat is reported in the S1 cycle of that beat, as a
// completion is, so its slot is free again at once: at a read latency that
// needs every slot, and at one that needs all but one, the stream never
// overflows and every report comes 2 cycles after its beat. Run twice, the
// second time after a monitor reset with the shorter latency.
class tst_missed_beat_stream extends dcm_test;
  localparam int READS = 300;
  localparam int MISSED = 20;

  function new(string test_name, dcm_vif_t test_vif, int unsigned test_seed);
    super.new(test_name, test_vif, test_seed);
    // Configuration pins invalid: the mode comes from the mode write alone.
    start_cfg = stim_cfg(0, 3'd1, 4'd4, 4'd3);
  endfunction

  task body();
    // A read in S1 cycle c with latency L completes in c+L and frees its slot
    // from c+L+1, so L slots are occupied at the start of each cycle of the
    // stream and the new read needs one more: L+1 slots.
    stream(TB_PEND_DEPTH - 1);
    stream(TB_PEND_DEPTH - 2);
  endtask

  task stream(int read_lat);
    longint    reset_last;
    longint    first_pin;
    longint    end_cycle;
    int        first_seen;
    int        n_complete;
    int        n_abandoned;
    int        max_occupancy;
    longint    first_bad;
    tst_snap_t s;
    string     what;
    what = $sformatf("read latency %0d", read_lat);
    expect_true({what, ": the mode register encodes the latency"}, read_lat >= 2 && read_lat <= 15);
    gen.monitor_reset(10);
    // The last pin cycle with rst_n low: the stamp of S1 cycle x is x - reset_last - 1.
    reset_last = gen.k;
    first_seen = watch.seen.size();
    gen.mrs(0, 3'd1, 4'(read_lat), 4'd1);
    gen.idle(30);
    gen.act(0, TB_ROW_W'(1));
    first_pin = gen.k + 1;
    for (int i = 0; i < READS; i++) gen.col(0, 0, TB_COL_W'(i), i != MISSED);
    gen.drain(8);
    end_cycle = watch.cycle;
    $display("[%0d] %s: %0d reads from pin cycle %0d, reports from cycle %0d", gen.k, what, READS,
             first_pin, first_pin + longint'(read_lat) + 2);

    // Every read, in issue order: shown 2 cycles after its beat's pin cycle.
    expect_eq({what, ": reports"}, 64'(watch.seen.size() - first_seen), 64'(READS));
    n_complete  = 0;
    n_abandoned = 0;
    for (int i = 0; i < READS && first_seen + i < watch.seen.size(); i++) begin
      tst_report_t r = watch.seen[first_seen+i];
      longint      beat_pin = first_pin + longint'(i) + longint'(read_lat);
      string       which = $sformatf("%s, read %0d", what, i);
      if (r.outcome === 1'b1) n_abandoned++;
      else if (r.outcome === 1'b0) n_complete++;
      expect_eq({which, ": column, in issue order"}, 64'(r.col), 64'(i));
      expect_eq({which, ": shown 2 cycles after its beat"}, 64'(r.cycle), 64'(beat_pin + 2));
      expect_eq({which, ": outcome"}, 64'(r.outcome), 64'(i == MISSED));
      expect_eq({which, ": reason"}, 64'(r.reason),
                64'(i == MISSED ? STIM_R_DATA_INCOMPLETE : STIM_R_NONE));
      expect_eq({which, ": direction read"}, 64'(r.dir), 64'(0));
      expect_eq({which, ": bank"}, 64'(r.bank), 64'(0));
      expect_eq({which, ": row"}, 64'(r.row), 64'(1));
      expect_eq({which, ": row flag"}, 64'(r.row_flag), 64'(STIM_RES_KNOWN));
      expect_eq({which, ": burst code"}, 64'(r.bl), 64'(1));
      expect_eq({which, ": burst flag"}, 64'(r.bflag), 64'(STIM_RES_KNOWN));
      expect_eq({which, ": issue stamp"}, 64'(r.issue_ts),
                64'(TB_TS_W'(first_pin + longint'(i) - reset_last)));
      // End stamp: the S1 cycle after the beat's pin cycle, missed or not.
      expect_eq({which, ": end stamp"}, 64'(r.end_ts), 64'(TB_TS_W'(beat_pin - reset_last)));
    end
    expect_eq({what, ": complete reports"}, 64'(n_complete), 64'(READS - 1));
    expect_eq({what, ": abandoned reports, the missed beat only"}, 64'(n_abandoned), 64'(1));

    // The missed beat on the pins: report and pulse in the same cycle.
    s = watch.at(first_pin + longint'(MISSED) + longint'(read_lat) + 2);
    expect_eq({what, ": m_txn_valid 2 cycles after the missed beat"}, 64'(s.valid), 64'(1));
    expect_eq({what, ": DATA_INCOMPLETE pulse 2 cycles after the missed beat"}, 64'(s.pulse[3]),
              64'(1));
    expect_eq({what, ": one DATA_INCOMPLETE pulse"}, 64'(watch.count_pulses(3, reset_last + 1)),
              64'(1));

    // No drop and no orphan anywhere in the stream; the queue never holds
    // more than the L slots of the reads in flight.
    max_occupancy = 0;
    first_bad = -1;
    for (longint c = reset_last + 1; c <= end_cycle; c++) begin
      tst_snap_t h = watch.at(c);
      if (first_bad < 0 && (h.pulse[2] !== 1'b0 || h.pulse[1] !== 1'b0 || h.overflow !== '0 ||
                            h.orphan !== '0))
        first_bad = c;
      if (int'(h.occupancy) > max_occupancy) max_occupancy = int'(h.occupancy);
    end
    expect_eq({what, ": first cycle with OVERFLOW or ORPHAN_DATA (-1: none)"}, 64'(first_bad),
              64'(-1));
    expect_eq({what, ": most slots occupied"}, 64'(max_occupancy), 64'(read_lat));
    s = watch.now();
    expect_eq({what, ": overflow_count"}, 64'(s.overflow), 64'(0));
    expect_eq({what, ": orphan_data_count"}, 64'(s.orphan), 64'(0));
    expect_eq({what, ": OVERFLOW and ORPHAN_DATA sticky"}, 64'({s.sticky[2], s.sticky[1]}), 64'(0));
    expect_eq({what, ": completed_count"}, 64'(s.completed), 64'(READS - 1));
    expect_eq({what, ": abandoned_count"}, 64'(s.abandoned), 64'(1));
    expect_eq({what, ": data_incomplete_count"}, 64'(s.incomplete), 64'(1));
    expect_eq({what, ": illegal_cmd_count"}, 64'(s.illegal), 64'(0));
    expect_eq({what, ": occupancy after the drain"}, 64'(s.occupancy), 64'(0));
  endtask
endclass

// Report order after a stall. Eight WRITEs of 4 beats to one bank, one every
// other cycle, with the consumer stalled for three cycles while the first
// report is on m_txn_*: the completion kept during the stall goes out before
// the one finishing when the stall ends, which is kept in turn, and the
// reports after them come 2 cycles after their last beat again. Then a long
// walk of reads and writes at bursts of 4, 8 and 16 beats under random short
// stalls: each direction's reports in the order of its column commands, no
// OVERFLOW, and 2 cycles after the last beat once the last stall has drained.
class tst_stall_order extends dcm_test;
  localparam int WRITES = 8;
  localparam int SEGMENTS = 10;
  localparam int BURSTS = 100;  // per segment of the walk
  localparam int TAIL_BURSTS = 40;  // after the last stall, ready high
  localparam int STALL_RATE = 50;  // per mille of the cycles a stall may start in

  // One column command of the walk as the controller issued it.
  typedef struct {
    bit                dir;
    bit [TB_COL_W-1:0] col;
    longint            pin;
    longint            last_beat;  // pin cycle of its last data beat
  } walk_cmd_t;

  walk_cmd_t walk_cmds                                                          [$];
  int        walk_first_seen;
  longint    walk_first_pin;
  longint    last_stall_end;  // last pin cycle with m_txn_ready low, -1 if none
  int        last_stall_len;
  int        n_stalls;
  int        n_stall_cycles;
  int        n_walk_cycles;
  int        n_no_burst;

  function new(string test_name, dcm_vif_t test_vif, int unsigned test_seed);
    super.new(test_name, test_vif, test_seed);
    // Configuration pins invalid: the mode comes from the mode writes alone.
    start_cfg = stim_cfg(0, 3'd1, 4'd4, 4'd3);
  endfunction

  task body();
    directed();
    walk();
  endtask

  // ------------------------------------------------------------ directed

  task directed();
    longint    reset_last;
    longint    p;
    int        first_seen;
    longint    exp_cycle  [WRITES];
    longint    exp_taken  [WRITES];
    longint    first_bad;
    tst_snap_t s;
    gen.monitor_reset(10);
    // The last pin cycle with rst_n low: the stamp of S1 cycle x is x - reset_last - 1.
    reset_last = gen.k;
    first_seen = watch.seen.size();
    gen.prea();
    // Burst code 2 (4 beats, 2 data cycles), read latency 5, write latency 4.
    gen.mrs(0, 3'd2, 4'd5, 4'd4);
    gen.idle(30);
    gen.act(0, TB_ROW_W'(1));
    gen.idle(2);
    p = gen.k + 1;
    // Pin cycles p to p+14: a WRITE in every even one, its strobes 4 and 5
    // cycles later; m_txn_ready low in p+7, p+8 and p+9.
    for (int offset = 0; offset <= 2 * (WRITES - 1); offset++) begin
      gen.set_ready(!(offset >= 7 && offset <= 9));
      if (offset % 2 == 0) gen.col(1, 0, TB_COL_W'(2 * offset));
      else gen.idle(1);
    end
    gen.set_ready(1);
    gen.drain(8);
    $display("[%0d] stall_order: %0d WRITEs from pin cycle %0d, ready low in %0d..%0d", gen.k,
             WRITES, p, p + 7, p + 9);

    // The specification's selection, cycle by cycle: column 0 on the pins
    // from p+7 (2 cycles after its last beat in p+5), held through the stall
    // and taken at the edge ending p+10; column 4 completed in the stall and
    // was kept, so it goes in p+11 although column 8 completes in that S1
    // cycle; column 8, kept behind it, in p+12; from column 12 on nothing is
    // kept and each report is 2 cycles after its last beat (p+2i+5).
    exp_cycle = '{p + 7, p + 11, p + 12, p + 13, p + 15, p + 17, p + 19, p + 21};
    exp_taken = '{p + 10, p + 11, p + 12, p + 13, p + 15, p + 17, p + 19, p + 21};
    expect_eq("directed: reports", 64'(watch.seen.size() - first_seen), 64'(WRITES));
    for (int i = 0; i < WRITES && first_seen + i < watch.seen.size(); i++) begin
      tst_report_t r = watch.seen[first_seen+i];
      string       which = $sformatf("directed: report %0d", i);
      expect_eq({which, ": column, in completion order"}, 64'(r.col), 64'(4 * i));
      expect_eq({which, ": first cycle on m_txn_*"}, 64'(r.cycle - p), 64'(exp_cycle[i] - p));
      expect_eq({which, ": cycle it was taken in"}, 64'(r.taken - p), 64'(exp_taken[i] - p));
      expect_eq({which, ": outcome COMPLETE"}, 64'(r.outcome), 64'(0));
      expect_eq({which, ": reason NONE"}, 64'(r.reason), 64'(STIM_R_NONE));
      expect_eq({which, ": direction write"}, 64'(r.dir), 64'(1));
      expect_eq({which, ": bank"}, 64'(r.bank), 64'(0));
      expect_eq({which, ": row"}, 64'(r.row), 64'(1));
      expect_eq({which, ": row flag"}, 64'(r.row_flag), 64'(STIM_RES_KNOWN));
      expect_eq({which, ": burst code"}, 64'(r.bl), 64'(2));
      expect_eq({which, ": burst flag"}, 64'(r.bflag), 64'(STIM_RES_KNOWN));
      // The WRITE in pin cycle p+2i is acted on in S1 cycle p+2i+1; its last
      // beat, in pin cycle p+2i+5, completes it in S1 cycle p+2i+6.
      expect_eq({which, ": issue stamp"}, 64'(r.issue_ts),
                64'(TB_TS_W'(p + 2 * longint'(i) - reset_last)));
      expect_eq({which, ": end stamp"}, 64'(r.end_ts),
                64'(TB_TS_W'(p + 2 * longint'(i) + 5 - reset_last)));
    end
    // m_txn_valid in each cycle from p+6 to p+22: high exactly in the cycles
    // a report is shown (column 0 for four cycles, the others one each).
    for (longint c = p + 6; c <= p + 22; c++) begin
      tst_snap_t h = watch.at(c);
      bit        exp_valid;
      exp_valid = (c >= p + 7 && c <= p + 13) || c == p + 15 || c == p + 17 || c == p + 19 ||
          c == p + 21;
      expect_eq($sformatf("directed: m_txn_valid in cycle p+%0d", c - p), 64'(h.valid),
                64'(exp_valid));
    end
    first_bad = -1;
    for (longint c = reset_last + 1; c <= watch.cycle; c++) begin
      tst_snap_t h = watch.at(c);
      if (first_bad < 0 && (h.pulse !== '0 || h.overflow !== '0)) first_bad = c;
    end
    expect_eq("directed: first cycle with an error pulse or OVERFLOW (-1: none)", 64'(first_bad),
              64'(-1));
    s = watch.now();
    expect_eq("directed: no error class raised", 64'(s.sticky), 64'(0));
    expect_eq("directed: overflow_count", 64'(s.overflow), 64'(0));
    expect_eq("directed: completed_count", 64'(s.completed), 64'(WRITES));
    expect_eq("directed: abandoned_count", 64'(s.abandoned), 64'(0));
    expect_eq("directed: occupancy after the drain", 64'(s.occupancy), 64'(0));
  endtask

  // ------------------------------------------------------------ walk

  // Segments, each at its own mode: one burst every D cycles (D at least the
  // data cycles), reads and writes at random to a few open banks, and a stall
  // of 1 to D+1 cycles starting in about 5 % of the cycles while nothing is
  // kept. A stall of at most D+1 cycles delays a slot's release by at most
  // D+1 cycles, so with floor((L+cycles)/D) <= PEND_DEPTH-2 for both
  // latencies L no column command finds the queue full.
  task walk();
    int banks  [$];
    int n_bank;
    walk_first_seen = watch.seen.size();
    walk_first_pin  = gen.k + 1;
    last_stall_end  = -1;
    last_stall_len  = 0;
    n_stalls        = 0;
    n_stall_cycles  = 0;
    n_walk_cycles   = 0;
    n_no_burst      = 0;
    n_bank          = TB_BANKS < 4 ? TB_BANKS : 4;
    for (int seg = 0; seg < SEGMENTS; seg++) begin
      bit [2:0] code;
      int       cycles;
      int       stride;
      int       lat_max;
      bit [3:0] rl;
      bit [3:0] wl;
      code    = 3'(2 + dcm_ctrl_stim::rnd(3));
      cycles  = stim_cycles_of(code);
      stride  = cycles + int'(dcm_ctrl_stim::rnd(3));
      lat_max = (TB_PEND_DEPTH - 1) * stride - cycles - 1;
      if (lat_max > 15) lat_max = 15;
      rl = 4'(2 + dcm_ctrl_stim::rnd(lat_max - 1));
      wl = 4'(1 + dcm_ctrl_stim::rnd(lat_max));
      gen.set_ready(1);
      gen.resync(code, rl, wl);
      banks.delete();
      for (int b = 0; b < n_bank; b++) begin
        int bank = (b * TB_BANKS) / n_bank;
        gen.act(bank, rnd_row());
        banks.push_back(bank);
      end
      gen.idle(2);
      $display("[%0d] stall_order walk segment %0d: burst code %0d, D=%0d, RL=%0d, WL=%0d", gen.k,
               seg, code, stride, rl, wl);
      segment(seg == SEGMENTS - 1, stride, banks);
    end
    gen.set_ready(1);
    gen.drain(8);
    check_walk();
  endtask

  task segment(bit last_segment, int stride, int banks[$]);
    int stall_left = 0;
    int total = BURSTS + (last_segment ? TAIL_BURSTS : 0);
    for (int n = 0; n < total * stride; n++) begin
      longint pin = gen.k + 1;
      bit     stalls_on = !(last_segment && n >= BURSTS * stride);
      // m_txn_ready of this pin cycle, before the S1 cycle that samples it.
      if (stall_left > 0) begin
        stall_left--;
        gen.set_ready(0);
      end else if (stalls_on && gen.view.kept_count() == 0 && dcm_ctrl_stim::chance(
              STALL_RATE
          )) begin
        last_stall_len = 1 + int'(dcm_ctrl_stim::rnd(stride + 1));
        last_stall_end = pin + longint'(last_stall_len) - 1;
        stall_left = last_stall_len - 1;
        n_stalls++;
        gen.set_ready(0);
      end else gen.set_ready(1);
      n_walk_cycles++;
      if (!gen.cur.ready) n_stall_cycles++;
      gen.begin_cycle();
      if (n % stride == 0) begin
        bit dir = 1'(dcm_ctrl_stim::rnd(2));
        int bank = banks[dcm_ctrl_stim::rnd(banks.size())];
        // The direction with the longer latency is always free: its window
        // comes after every window already scheduled.
        if (!gen.col_ok(dir, bank)) dir = !dir;
        if (gen.col_ok(dir, bank)) begin
          walk_cmd_t cmd;
          cmd.dir = dir;
          cmd.col = gen.tag();
          cmd.pin = pin;
          gen.put_col(dir, bank, cmd.col);
          cmd.last_beat = gen.last_col_last;
          walk_cmds.push_back(cmd);
        end else n_no_burst++;
      end
      gen.end_cycle();
    end
  endtask

  function void check_walk();
    walk_cmd_t by_dir    [2] [$];
    int        next      [2];
    int        n_late;
    int        n_tail;
    longint    tail_from;
    longint    first_bad;
    tst_snap_t s;
    foreach (walk_cmds[i]) by_dir[walk_cmds[i].dir].push_back(walk_cmds[i]);
    $display(
        "[%0d] stall_order walk: %0d column commands (%0d reads, %0d writes) in %0d cycles, %0d stalls over %0d cycles, the last ending in pin cycle %0d",
        gen.k, walk_cmds.size(), by_dir[0].size(), by_dir[1].size(), n_walk_cycles, n_stalls,
        n_stall_cycles, last_stall_end);
    expect_eq("walk: a burst at every burst slot", 64'(n_no_burst), 64'(0));
    expect_eq("walk: reports", 64'(watch.seen.size() - walk_first_seen), 64'(walk_cmds.size()));
    expect_true("walk: reads and writes issued", by_dir[0].size() > 0 && by_dir[1].size() > 0);
    expect_true("walk: the consumer stalled", n_stalls > 0);
    // Nothing is kept 2S cycles after a stall of S cycles: its kept slots, at
    // most one per two of its cycles (a window is at least two cycles), go one
    // per cycle while at most one joins them every two cycles.
    tail_from = last_stall_end + 2 * longint'(last_stall_len) + 1;
    next = '{0, 0};
    n_late = 0;
    n_tail = 0;
    for (int i = walk_first_seen; i < watch.seen.size(); i++) begin
      tst_report_t r = watch.seen[i];
      int          d = int'(r.dir);
      walk_cmd_t   cmd;
      string       which;
      which = $sformatf("walk: report %0d (%s)", i - walk_first_seen, d != 0 ? "write" : "read");
      expect_eq({which, ": outcome COMPLETE"}, 64'(r.outcome), 64'(0));
      expect_true({which, ": a column command of its direction left"}, next[d] < by_dir[d].size());
      if (next[d] >= by_dir[d].size()) continue;
      cmd = by_dir[d][next[d]];
      next[d]++;
      expect_eq({which, ": column, in the order of its direction's column commands"}, 64'(r.col),
                64'(cmd.col));
      if (r.cycle > cmd.last_beat + 2) n_late++;
      if (cmd.last_beat >= tail_from) begin
        n_tail++;
        expect_eq({
                  which,
                  $sformatf(
                      ": after the last stall, cycles after its last beat in %0d", cmd.last_beat
                  )
                  }, 64'(r.cycle - cmd.last_beat), 64'(2));
      end
    end
    $display("[%0d] stall_order walk: %0d reports delayed by a stall, %0d checked after the last",
             gen.k, n_late, n_tail);
    expect_true("walk: a stall delayed a report", n_late > 0);
    expect_true("walk: reports after the last stall", n_tail >= TAIL_BURSTS / 2);
    first_bad = -1;
    for (longint c = walk_first_pin; c <= watch.cycle; c++) begin
      tst_snap_t h = watch.at(c);
      if (first_bad < 0 && (h.pulse[2] !== 1'b0 || h.overflow !== '0)) first_bad = c;
    end
    expect_eq("walk: first cycle with OVERFLOW (-1: none)", 64'(first_bad), 64'(-1));
    s = watch.now();
    expect_eq("walk: no error class raised", 64'(s.sticky), 64'(0));
    expect_eq("walk: overflow_count", 64'(s.overflow), 64'(0));
    expect_eq("walk: abandoned_count", 64'(s.abandoned), 64'(0));
    expect_eq("walk: occupancy after the drain", 64'(s.occupancy), 64'(0));
  endfunction
endclass

function automatic dcm_test dcm_make_test(string name, dcm_vif_t vif, int unsigned seed);
  case (name)
    "main_path": begin
      tst_main_path t = new(name, vif, seed);
      return t;
    end
    "one_cmd_per_clock": begin
      tst_one_cmd_per_clock t = new(name, vif, seed);
      return t;
    end
    "queue_overflow": begin
      tst_queue_overflow t = new(name, vif, seed);
      return t;
    end
    "late_attach": begin
      tst_late_attach t = new(name, vif, seed);
      return t;
    end
    "precharge_all_mid_burst": begin
      tst_precharge_all_mid_burst t = new(name, vif, seed);
      return t;
    end
    "orphan_data": begin
      tst_orphan_data t = new(name, vif, seed);
      return t;
    end
    "cfg_change_queue_full": begin
      tst_cfg_change_queue_full t = new(name, vif, seed);
      return t;
    end
    "mode_sources": begin
      tst_mode_sources t = new(name, vif, seed);
      return t;
    end
    "illegal_rows": begin
      tst_illegal_rows t = new(name, vif, seed);
      return t;
    end
    "random_mixed": begin
      tst_random_mixed t = new(name, vif, seed);
      return t;
    end
    "reset_cfg_change": begin
      tst_reset_cfg_change t = new(name, vif, seed);
      return t;
    end
    "consistency_fault": begin
      tst_consistency_fault t = new(name, vif, seed);
      return t;
    end
    "consistency_fault_two_banks": begin
      tst_consistency_fault_two_banks t = new(name, vif, seed);
      return t;
    end
    "consistency_fault_open_row": begin
      tst_consistency_fault_open_row t = new(name, vif, seed);
      return t;
    end
    "consistency_quiet": begin
      tst_consistency_quiet t = new(name, vif, seed);
      return t;
    end
    "missed_beat_stream": begin
      tst_missed_beat_stream t = new(name, vif, seed);
      return t;
    end
    "stall_order": begin
      tst_stall_order t = new(name, vif, seed);
      return t;
    end
    default: return null;
  endcase
endfunction

/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on DECLFILENAME */
