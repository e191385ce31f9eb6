// Tests of the top-level bench. Each drives the design through the controller
// model while the checker environment compares every output with the reference
// model; each also checks its own targets on the pins, with expected values
// from the specification and from what the stimulus drove.

// Several classes share this file, and their members are reached through
// handles, which the lint's used-signal analysis does not follow.
/* verilator lint_off DECLFILENAME */
/* verilator lint_off UNUSEDSIGNAL */

// A violation record as it appeared on m_viol_*, with the first cycle shown.
typedef struct {
  longint              cycle;
  logic [14:0]         rules;
  logic [3:0]          kind;
  logic [TB_BA_W-1:0]  bank;
  logic [TB_FIG_W-1:0] spacing;
  logic [TB_TS_W-1:0]  ts;
} tst_rec_t;

// Watches the pins in the middle of every cycle: records in the order shown,
// pulses per class, the hold rule of a stalled record, the last outputs.
class dcs_test_watch;
  dcs_vif_t    vif;
  longint      cycle;
  tst_rec_t    seen                                        [         $];
  longint      pulse_count                                 [TB_CLASSES];
  longint      pulse_cycles;  // cycles with any rule pulse
  bit          prev_valid;
  bit          prev_ready;
  bit          prev_rst_n;
  tst_rec_t    held;
  int unsigned hold_breaks;
  dcs_out_t    now;
  dcs_out_t    hist                                        [         $];  // hist[c-1] is cycle c

  function new(dcs_vif_t vif_h);
    vif   = vif_h;
    cycle = 0;
    foreach (pulse_count[i]) pulse_count[i] = 0;
    pulse_cycles = 0;
    prev_valid   = 0;
    prev_ready   = 0;
    prev_rst_n   = 0;
    hold_breaks  = 0;
  endfunction

  function tst_rec_t sample_rec();
    tst_rec_t r;
    r.cycle = cycle;
    r.rules = vif.m_viol_rules;
    r.kind = vif.m_viol_kind;
    r.bank = vif.m_viol_bank;
    r.spacing = vif.m_viol_spacing;
    r.ts = vif.m_viol_ts;
    return r;
  endfunction

  static function bit same(tst_rec_t a, tst_rec_t b);
    return a.rules === b.rules && a.kind === b.kind && a.bank === b.bank &&
        a.spacing === b.spacing && a.ts === b.ts;
  endfunction

  task run();
    forever begin
      bit valid;
      @(negedge vif.clk);
      cycle++;
      now.m_viol_valid = vif.m_viol_valid;
      now.viol_occupancy = vif.viol_occupancy;
      now.err_pulse = vif.err_pulse;
      now.err_sticky = vif.err_sticky;
      now.err_count = vif.err_count;
      now.cmd_count = vif.cmd_count;
      now.first_err_valid = vif.first_err_valid;
      now.first_err_class = vif.first_err_class;
      now.first_err_bank = vif.first_err_bank;
      now.first_err_spacing = vif.first_err_spacing;
      now.first_err_ts = vif.first_err_ts;
      now.min_spacing = vif.min_spacing;
      now.cfg_applied = vif.cfg_applied;
      now.cfg_err = vif.cfg_err;
      hist.push_back(now);
      foreach (pulse_count[i]) if (vif.err_pulse[i] === 1'b1) pulse_count[i]++;
      if (vif.err_pulse[14:0] !== 15'd0) pulse_cycles++;
      valid = vif.m_viol_valid === 1'b1;
      if (valid && (!prev_valid || prev_ready)) begin
        held = sample_rec();
        seen.push_back(held);
      end else if (prev_valid && !prev_ready && prev_rst_n && (!valid || !same(held, sample_rec())))
        hold_breaks++;
      // A block reset at the last edge empties the FIFO: no hold across it.
      prev_rst_n = vif.rst_n === 1'b1;
      prev_valid = valid;
      prev_ready = vif.m_viol_ready === 1'b1;
    end
  endtask

  function dcs_out_t at(longint c);
    if (c < 1 || c > longint'(hist.size())) return now;
    return hist[c-1];
  endfunction

  function longint count_of(int cls);
    return longint'(now.err_count[cls*TB_CNT_W+:TB_CNT_W]);
  endfunction

  function int min_of(int rule);
    return int'(now.min_spacing[rule*TB_FIG_W+:TB_FIG_W]);
  endfunction
endclass

class dcs_test;
  string          name;
  int unsigned    seed;
  dcs_vif_t       vif;
  dcs_checker_env env;
  dcs_ctrl_stim   gen;
  dcs_test_watch  watch;
  int unsigned    watchdog_cycles;
  int unsigned    own_checks;
  int unsigned    own_fails;
  string          need_cover      [$];  // cover points the test must hit

  function new(string test_name, dcs_vif_t test_vif, int unsigned test_seed);
    name = test_name;
    vif = test_vif;
    seed = test_seed;
    watchdog_cycles = 100000;
    own_checks = 0;
    own_fails = 0;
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

  // Waits until the watch has sampled the cycle driven last.
  task sync();
    @(negedge vif.clk);
    #1;
  endtask

  function int mark();
    return watch.seen.size();
  endfunction

  // Exactly one record shown since `from`, with these fields.
  function void expect_record(string what, int from, bit [14:0] rules, int kind, int bank,
                              int spacing, longint pin_cycle);
    int n = watch.seen.size() - from;
    expect_eq({what, ": records shown"}, 64'(n), 64'(1));
    if (n < 1) return;
    expect_eq({what, ": rules"}, 64'(watch.seen[from].rules), 64'(rules));
    expect_eq({what, ": kind"}, 64'(watch.seen[from].kind), 64'(kind));
    expect_eq({what, ": bank"}, 64'(watch.seen[from].bank), 64'(bank));
    expect_eq({what, ": spacing"}, 64'(watch.seen[from].spacing), 64'(spacing));
    expect_eq({what, ": stamp"}, 64'(watch.seen[from].ts),
              64'(TB_TS_W'(pin_cycle - gen.last_rst_k)));
  endfunction

  function void expect_no_record(string what, int from);
    expect_eq({what, ": records shown"}, 64'(watch.seen.size() - from), 64'(0));
  endfunction

  // ------------------------------------------------------------ flow

  function void fail(string why);
    $display("TEST FAILED: %s seed=%0d %s", name, seed, why);
    void'(env.print_summary());
    env.cov.print();
    $fatal(1, "TEST FAILED: %s", name);
  endfunction

  task watchdog();
    repeat (watchdog_cycles) @(posedge vif.clk);
    fail($sformatf("watchdog: no end after %0d cycles", watchdog_cycles));
  endtask

  // Monitor reset, a device reset (every history known, AGE_MAX), then `c` applied.
  task start(dcs_cfg_t c, int reset_cycles = 4);
    gen.monitor_reset(reset_cycles);
    gen.device_reset(2);
    gen.idle(2);
    gen.apply(c);
    gen.idle(2);
  endtask

  // Only `rule` enabled, at `fig`; the others disabled with random figures.
  static function dcs_cfg_t only_rule(int rule, int unsigned fig);
    dcs_cfg_t c = dcs_ctrl_stim::random_cfg(0, 0);
    c.en = 0;
    c.en[rule] = 1;
    c.fig[rule] = fig;
    return c;
  endfunction

  function int rnd_bank();
    return int'(dcs_ctrl_stim::rnd(TB_BANKS));
  endfunction

  function int other_bank(int bank);
    return (bank + 1 + int'(dcs_ctrl_stim::rnd(TB_BANKS - 1))) % TB_BANKS;
  endfunction

  // The pair of `rule`: its "from" command(s), then its "to" command `spacing`
  // cycles after the event the rule measures from. Returns the "to" command.
  task pair(int rule, int spacing, output int to_kind, output int to_bank, output longint to_cycle);
    int b = rnd_bank();
    int c = other_bank(b);
    int col[2] = '{K_RD, K_WR};
    int any[8] = '{K_ACT, K_RD, K_WR, K_PRE, K_PREA, K_REF, K_RSVD, K_MRW};
    to_bank = b;
    case (rule)
      R_RCD: begin
        gen.cmd_then(K_ACT, b, spacing);
        to_kind = col[dcs_ctrl_stim::rnd(2)];
      end
      R_RP: begin
        gen.cmd_then(dcs_ctrl_stim::rnd(2) != 0 ? K_PRE : K_PREA, b, spacing);
        to_kind = K_ACT;
      end
      R_RAS: begin
        gen.cmd_then(K_ACT, b, spacing);
        to_kind = K_PRE;
      end
      R_RC: begin
        gen.cmd_then(K_ACT, b, spacing);
        to_kind = K_ACT;
      end
      R_RRD: begin
        gen.cmd_then(K_ACT, c, spacing);
        to_kind = K_ACT;
      end
      R_FAW: begin
        // Four ACTIVATEs to four banks, the fifth `spacing` after the first.
        gen.cmd(K_ACT, (b + 1) % TB_BANKS);
        gen.cmd(K_ACT, (b + 2) % TB_BANKS);
        gen.cmd(K_ACT, (b + 3) % TB_BANKS);
        gen.cmd_then(K_ACT, (b + 4) % TB_BANKS, spacing - 3);
        to_kind = K_ACT;
      end
      R_CCD: begin
        gen.cmd_then(col[dcs_ctrl_stim::rnd(2)], c, spacing);
        to_kind = col[dcs_ctrl_stim::rnd(2)];
      end
      R_RTW: begin
        gen.cmd_then(K_RD, c, spacing);
        to_kind = K_WR;
      end
      R_WTR: begin
        gen.cmd_then(K_WR, c, spacing);
        to_kind = K_RD;
      end
      R_WR: begin
        gen.cmd_then(K_WR, b, spacing);
        to_kind = K_PRE;
      end
      R_RTP: begin
        gen.cmd_then(K_RD, b, spacing);
        to_kind = K_PRE;
      end
      R_RFC: begin
        gen.cmd_then(K_REF, c, spacing);
        to_kind = any[dcs_ctrl_stim::rnd(8)];
      end
      R_MRD: begin
        gen.cmd_then(K_MRW, c, spacing);
        to_kind = K_MRW;
      end
      R_MOD: begin
        gen.cmd_then(K_MRW, c, spacing);
        to_kind = any[dcs_ctrl_stim::rnd(7)];
      end
      default: begin
        // XPR: the release is the first cycle after the reset cycles.
        gen.device_reset(2);
        gen.idle(spacing);
        to_kind = any[dcs_ctrl_stim::rnd(8)];
      end
    endcase
    gen.cmd(to_kind, to_bank);
    to_cycle = gen.k;
  endtask

  // The smallest spacing a pair of `rule` can have.
  static function int closest(int rule);
    return rule == R_FAW ? 4 : (rule == R_XPR ? 0 : 1);
  endfunction

  // The "from" command(s) of a pair of `rule`: one command, the four
  // ACTIVATEs of FAW, or the device reset of XPR.
  task from_commands(int rule, int b, int c);
    case (rule)
      R_RCD, R_RAS, R_RC: gen.cmd(K_ACT, b);
      R_RRD: gen.cmd(K_ACT, c);
      R_FAW: begin
        gen.cmd(K_ACT, (b + 1) % TB_BANKS);
        gen.cmd(K_ACT, (b + 2) % TB_BANKS);
        gen.cmd(K_ACT, (b + 3) % TB_BANKS);
        gen.cmd(K_ACT, (b + 4) % TB_BANKS);
      end
      R_RP: gen.cmd(K_PRE, b);
      R_CCD, R_RTW: gen.cmd(K_RD, c);
      R_WTR: gen.cmd(K_WR, c);
      R_WR: gen.cmd(K_WR, b);
      R_RTP: gen.cmd(K_RD, b);
      R_RFC: gen.cmd(K_REF, c);
      R_MRD, R_MOD: gen.cmd(K_MRW, c);
      default: gen.device_reset(1);
    endcase
  endtask

  function int to_kind(int rule);
    case (rule)
      R_RCD, R_CCD, R_WTR: return K_RD;
      R_RTW: return K_WR;
      R_RAS, R_WR, R_RTP: return K_PRE;
      R_MRD: return K_MRW;
      R_MOD, R_XPR: return K_REF;
      default: return K_ACT;
    endcase
  endfunction

  task run();
    void'($urandom(seed == 0 ? 32'd1 : seed));
    gen   = new(vif);
    env   = new(vif);
    watch = new(vif);
    gen.init_pins();
    fork
      env.run();
      watch.run();
      watchdog();
    join_none
    $display("[0] test %s seed %0d, BANKS=%0d VIOL_DEPTH=%0d", name, seed, TB_BANKS, TB_VIOL_DEPTH);
    body();
    finish();
  endtask

  task finish();
    int missing;
    gen.idle(8);
    env.stop = 1;
    expect_eq("stalled record held on m_viol_*", 64'(watch.hold_breaks), 64'(0));
    missing = env.print_summary();
    env.cov.print();
    foreach (need_cover[i])
      if (env.cov.count(need_cover[i]) == 0) begin
        own_fails++;
        $display("CHECK FAILED cover point not hit: %s", need_cover[i]);
      end
    $display("own checks: %0d, failed %0d", own_checks, own_fails);
    if (missing != 0) fail($sformatf("%0d output groups never checked", missing));
    if (env.n_errors != 0) fail($sformatf("%0d scoreboard mismatches", env.n_errors));
    if (own_checks == 0) fail("the test made no check of its own");
    if (own_fails != 0) fail($sformatf("%0d own checks failed", own_fails));
    $display("TEST PASSED: %s seed=%0d checks=%0d", name, seed,
             env.checks() + longint'(own_checks));
    $finish;
  endtask
endclass

// Each rule broken by one cycle (spacing F-1) and met at its figure (spacing F).
class tst_rule_edges extends dcs_test;
  function new(string n, dcs_vif_t v, int unsigned s);
    super.new(n, v, s);
    for (int r = 0; r < TB_RULES; r++) begin
      need_cover.push_back($sformatf("%s at F-1 judged", dcs_rule_name(r)));
      need_cover.push_back($sformatf("%s at F judged", dcs_rule_name(r)));
      need_cover.push_back($sformatf("%s pulse", dcs_rule_name(r)));
    end
  endfunction

  task body();
    gen.monitor_reset(4);
    gen.device_reset(2);
    gen.idle(4);
    for (int r = 0; r < TB_RULES; r++) begin
      int unsigned fig = 5 + dcs_ctrl_stim::rnd(6);
      int kind, bank, m, exp_min;
      longint at, cnt_before;
      gen.apply(only_rule(r, fig));
      gen.idle(2 * fig + 8);
      gen.clear();
      gen.idle(3);
      cnt_before = watch.count_of(r);
      m = mark();
      pair(r, fig - 1, kind, bank, at);
      gen.idle(6);
      expect_record($sformatf("%s at F-1", dcs_rule_name(r)), m, 15'(1 << r), kind, bank, fig - 1,
                    at);
      expect_eq($sformatf("%s counter after F-1", dcs_rule_name(r)), 64'(watch.count_of(r)),
                64'(cnt_before + 1));
      expect_true($sformatf("%s sticky after F-1", dcs_rule_name(r)),
                  watch.now.err_sticky[r] === 1'b1);
      gen.idle(2 * fig + 8);
      m = mark();
      pair(r, fig, kind, bank, at);
      gen.idle(6);
      expect_no_record($sformatf("%s at F", dcs_rule_name(r)), m);
      expect_eq($sformatf("%s counter after F", dcs_rule_name(r)), 64'(watch.count_of(r)),
                64'(cnt_before + 1));
      exp_min = fig - 1;
      if (r == R_XPR) begin
        // A command in the release cycle itself: spacing 0.
        m = mark();
        pair(r, 0, kind, bank, at);
        gen.idle(6);
        expect_record("XPR in the release cycle", m, 15'(1 << r), kind, bank, 0, at);
        exp_min = 0;
      end
      expect_eq($sformatf("%s smallest spacing", dcs_rule_name(r)), 64'(watch.min_of(r)),
                64'(exp_min));
      gen.idle(2 * fig + 8);
    end
  endtask
endclass

// Each rule disabled, then enabled with a figure of 0: a pair closer than the
// figure raises nothing, its spacing is still recorded, cfg_err shows the zero.
class tst_rule_disabled extends dcs_test;
  function new(string n, dcs_vif_t v, int unsigned s);
    super.new(n, v, s);
    need_cover.push_back("cfg_err");
  endfunction

  task body();
    gen.monitor_reset(4);
    gen.device_reset(2);
    gen.idle(4);
    for (int r = 0; r < TB_RULES; r++) begin
      for (int variant = 0; variant < 2; variant++) begin
        dcs_cfg_t c = dcs_ctrl_stim::random_cfg(0, 0);
        int kind, bank, m;
        longint at;
        bit [14:0] exp_err;
        // Every other rule judged at a figure it cannot break here.
        for (int q = 0; q < TB_RULES; q++) c.fig[q] = 1;
        c.en = '1;
        c.en[R_XPR] = 0;
        if (variant == 0) begin
          c.en[r]  = 0;
          c.fig[r] = 9 + dcs_ctrl_stim::rnd(20);
        end else begin
          c.en[r]  = 1;
          c.fig[r] = 0;
        end
        exp_err = 0;
        for (int q = 0; q < TB_RULES; q++) exp_err[q] = c.en[q] && c.fig[q] == 0;
        gen.apply(c);
        gen.idle(40);
        expect_eq($sformatf("%s cfg_err (variant %0d)", dcs_rule_name(r), variant),
                  64'(watch.now.cfg_err), 64'(exp_err));
        gen.clear();
        gen.idle(3);
        m = mark();
        pair(r, closest(r), kind, bank, at);
        gen.idle(6);
        expect_no_record($sformatf("%s not judged (variant %0d)", dcs_rule_name(r), variant), m);
        expect_eq($sformatf("%s no pulse (variant %0d)", dcs_rule_name(r), variant),
                  64'(watch.now.err_sticky), 64'(0));
        expect_eq($sformatf("%s spacing recorded (variant %0d)", dcs_rule_name(r), variant),
                  64'(watch.min_of(r)), 64'(closest(r)));
      end
    end
  endtask
endclass

// FAW over a rolling window: the fifth ACTIVATE one cycle early and on time,
// the window moving with each ACTIVATE.
class tst_faw_window extends dcs_test;
  function new(string n, dcs_vif_t v, int unsigned s);
    super.new(n, v, s);
    need_cover.push_back("FAW at F-1 judged");
    need_cover.push_back("FAW at F judged");
  endfunction

  task body();
    gen.monitor_reset(4);
    gen.device_reset(2);
    gen.idle(4);
    for (int round = 0; round < 6; round++) begin
      int unsigned fig = 8 + dcs_ctrl_stim::rnd(12);
      int b = rnd_bank();
      int m;
      dcs_cfg_t c;
      // ACTIVATEs at these cycles: the fifth at F-1 from the first (early), the
      // sixth at F from the second and the seventh at F from the third (on
      // time), the eighth at F-1 from the fourth (early).
      int when[8] = '{0, 2, 3, 5, fig - 1, fig + 2, fig + 3, fig + 4};
      longint at[8];
      int fifth_bank = (b + 4) % TB_BANKS;
      c = only_rule(R_FAW, fig);
      c.en[R_RRD] = 1;
      c.fig[R_RRD] = 1;
      gen.apply(c);
      gen.idle(int'(fig) + 4);
      m = mark();
      for (int i = 0; i < 8; i++) begin
        if (i > 0) gen.idle(when[i] - when[i-1] - 1);
        gen.cmd(K_ACT, (b + i) % TB_BANKS);
        at[i] = gen.k;
      end
      gen.idle(6);
      expect_eq($sformatf("FAW round %0d records", round), 64'(watch.seen.size() - m), 64'(2));
      if (watch.seen.size() - m == 2) begin
        expect_eq("FAW fifth early: rules", 64'(watch.seen[m].rules), 64'(1 << R_FAW));
        expect_eq("FAW fifth early: spacing", 64'(watch.seen[m].spacing), 64'(fig - 1));
        expect_eq("FAW fifth early: bank", 64'(watch.seen[m].bank), 64'(fifth_bank));
        expect_eq("FAW fifth early: stamp", 64'(watch.seen[m].ts),
                  64'(TB_TS_W'(at[4] - gen.last_rst_k)));
        expect_eq("FAW eighth early: rules", 64'(watch.seen[m+1].rules), 64'(1 << R_FAW));
        expect_eq("FAW eighth early: spacing", 64'(watch.seen[m+1].spacing), 64'(fig - 1));
        expect_eq("FAW eighth early: stamp", 64'(watch.seen[m+1].ts),
                  64'(TB_TS_W'(at[7] - gen.last_rst_k)));
      end
      gen.idle(int'(fig) + 8);
    end
  endtask
endclass

// PRECHARGE_ALL against RAS, WR and RTP of the latest bank, every bank in turn,
// and against RP of every bank; the record names the bank whose history broke.
class tst_prea_all_banks extends dcs_test;
  function new(string n, dcs_vif_t v, int unsigned s);
    super.new(n, v, s);
    need_cover.push_back("record with two or more rules");
  endfunction

  task body();
    dcs_cfg_t    c = dcs_ctrl_stim::random_cfg(0, 0);
    int unsigned f_ras = 6 + dcs_ctrl_stim::rnd(6);
    int unsigned f_rp = 4 + dcs_ctrl_stim::rnd(6);
    int unsigned f_wr = 4 + dcs_ctrl_stim::rnd(6);
    int unsigned f_rtp = 4 + dcs_ctrl_stim::rnd(6);
    int          m;
    longint      at;
    c.en = 0;
    c.en[R_RAS] = 1;
    c.fig[R_RAS] = f_ras;
    c.en[R_RP] = 1;
    c.fig[R_RP] = f_rp;
    c.en[R_WR] = 1;
    c.fig[R_WR] = f_wr;
    c.en[R_RTP] = 1;
    c.fig[R_RTP] = f_rtp;
    start(c);
    // RAS: every bank open, bank b the latest; PRECHARGE_ALL one cycle early.
    for (int b = 0; b < TB_BANKS; b++) begin
      for (int o = 1; o < TB_BANKS; o++) gen.cmd(K_ACT, (b + o) % TB_BANKS);
      gen.idle(int'(f_ras) + 2);
      gen.cmd_then(K_ACT, b, int'(f_ras) - 1);
      m = mark();
      gen.cmd(K_PREA, other_bank(b));
      at = gen.k;
      gen.idle(6);
      expect_record($sformatf("PREA RAS early, latest bank %0d", b), m, 15'(1 << R_RAS), K_PREA, b,
                    int'(f_ras) - 1, at);
      // RP of bank b after that PRECHARGE_ALL: met at its figure.
      gen.idle(int'(f_rp) - 1);
      m = mark();
      gen.cmd(K_ACT, b);
      gen.idle(6);
      expect_no_record($sformatf("ACT bank %0d at RP after PREA", b), m);
      // RP of the next bank one cycle early, after a PRECHARGE_ALL that meets RAS.
      gen.idle(int'(f_ras) + 2);
      gen.cmd_then(K_PREA, b, int'(f_rp) - 1);
      m = mark();
      gen.cmd(K_ACT, (b + 1) % TB_BANKS);
      at = gen.k;
      gen.idle(6);
      expect_record($sformatf("RP early after PREA, bank %0d", (b + 1) % TB_BANKS), m,
                    15'(1 << R_RP), K_ACT, (b + 1) % TB_BANKS, int'(f_rp) - 1, at);
      gen.idle(int'(f_ras) + 2);
    end
    // WR and RTP: the record names the last WRITE's or READ's bank.
    for (int b = 0; b < TB_BANKS; b++) begin
      int rb = other_bank(b);
      gen.idle(20);
      gen.cmd_then(K_WR, b, int'(f_wr) - 1);
      m = mark();
      gen.cmd(K_PREA, rb);
      at = gen.k;
      gen.idle(6);
      expect_record($sformatf("PREA WR early, bank %0d", b), m, 15'(1 << R_WR), K_PREA, b,
                    int'(f_wr) - 1, at);
      gen.idle(20);
      gen.cmd_then(K_RD, rb, int'(f_rtp) - 1);
      m = mark();
      gen.cmd(K_PREA, b);
      at = gen.k;
      gen.idle(6);
      expect_record($sformatf("PREA RTP early, bank %0d", rb), m, 15'(1 << R_RTP), K_PREA, rb,
                    int'(f_rtp) - 1, at);
      // RAS and WR at once: the lowest rule (RAS) names the bank and spacing.
      gen.idle(20);
      gen.cmd(K_ACT, rb);
      gen.cmd(K_WR, b);
      m = mark();
      gen.cmd(K_PREA, b);
      at = gen.k;
      gen.idle(6);
      expect_record($sformatf("PREA RAS and WR, banks %0d/%0d", rb, b), m,
                    15'((1 << R_RAS) | (1 << R_WR)), K_PREA, rb, 2, at);
    end
  endtask
endclass

// Late attach: a pair whose first command came before the monitor reset is
// not judged; the first witnessed pair of each rule is. The command in the last
// cycle with rst_n low is witnessed.
class tst_late_attach extends dcs_test;
  function new(string n, dcs_vif_t v, int unsigned s);
    super.new(n, v, s);
    for (int r = 0; r < TB_RULES; r++)
      need_cover.push_back($sformatf("%s pair not witnessed", dcs_rule_name(r)));
  endfunction


  task body();
    for (int r = 0; r < TB_RULES; r++) begin
      int unsigned fig = 8 + dcs_ctrl_stim::rnd(6);
      dcs_cfg_t    c = only_rule(r, fig);
      int          b = rnd_bank();
      int          ob = other_bank(b);
      int m, kind, bank;
      longint at, from_at;
      // Attached and configured, with a long quiet history.
      start(c);
      gen.idle(int'(fig) + 4);
      // Case 1: the "from" command(s) two cycles before rst_n goes low; the
      // "to" command right after the release, with the apply: not judged.
      from_commands(r, b, ob);
      from_at = gen.k;
      gen.idle(1);
      gen.monitor_reset(2);
      gen.apply(c);
      m = mark();
      gen.cmd(to_kind(r), b);
      at = gen.k;
      gen.idle(6);
      expect_true($sformatf("%s unseen pair closer than its figure", dcs_rule_name(r)),
                  at - from_at < longint'(fig));
      expect_no_record($sformatf("%s pair across the attach", dcs_rule_name(r)), m);
      // Case 2: the first witnessed pair, one cycle early: judged.
      gen.idle(int'(fig) + 4);
      m = mark();
      pair(r, int'(fig) - 1, kind, bank, at);
      gen.idle(6);
      expect_record($sformatf("%s first witnessed pair", dcs_rule_name(r)), m, 15'(1 << r), kind,
                    bank, int'(fig) - 1, at);
      // Case 3: the "from" command in the last cycle with rst_n low is acted on.
      gen.idle(int'(fig) + 4);
      if (r != R_FAW && r != R_XPR) begin
        gen.begin_mon_reset();
        gen.idle(2);
        from_commands(r, b, ob);
        from_at = gen.k;
        gen.end_mon_reset();
        gen.apply(c);
        gen.idle(int'(fig) - 2);
        m = mark();
        gen.cmd(to_kind(r), b);
        at = gen.k;
        gen.idle(6);
        expect_record($sformatf("%s from the last reset cycle", dcs_rule_name(r)), m, 15'(1 << r),
                      to_kind(r), b, int'(fig) - 1, at);
      end
      gen.idle(int'(fig) + 4);
    end
  endtask
endclass

// Device reset, then commands at XPR-1, at XPR and in the release cycle; every
// command inside the figure is judged; the device keeps no history across its reset.
class tst_dev_reset_xpr extends dcs_test;
  function new(string n, dcs_vif_t v, int unsigned s);
    super.new(n, v, s);
    need_cover.push_back("XPR at F-1 judged");
    need_cover.push_back("XPR at F judged");
  endfunction

  task body();
    dcs_cfg_t    c = dcs_ctrl_stim::random_cfg(0, 0);
    int unsigned fig = 6 + dcs_ctrl_stim::rnd(10);
    int          m;
    longint      rel;
    c.en = 0;
    c.en[R_XPR] = 1;
    c.fig[R_XPR] = fig;
    start(c);
    for (int round = 0; round < 4; round++) begin
      // Every cycle from the release to F-1 after it carries a command.
      gen.device_reset(1 + round);
      rel = gen.k + 1;
      m   = mark();
      for (int s = 0; s < int'(fig); s++) gen.cmd(K_RSVD + 0 * s, rnd_bank());
      gen.cmd(K_REF, rnd_bank());
      gen.idle(6);
      expect_eq($sformatf("XPR round %0d records", round), 64'(watch.seen.size() - m), 64'(fig));
      for (int s = 0; s < int'(fig) && m + s < watch.seen.size(); s++) begin
        expect_eq($sformatf("XPR round %0d spacing %0d", round, s), 64'(watch.seen[m+s].spacing),
                  64'(s));
        expect_eq($sformatf("XPR round %0d stamp %0d", round, s), 64'(watch.seen[m+s].ts),
                  64'(TB_TS_W'(rel + longint'(s) - gen.last_rst_k)));
      end
      gen.idle(10);
    end
    // A figure of 1: a command in the release cycle (spacing 0) breaks it, one
    // a cycle later meets it.
    gen.apply(only_rule(R_XPR, 1));
    gen.idle(4);
    gen.device_reset(2);
    m = mark();
    gen.cmd(K_ACT, 0);
    rel = gen.k;
    gen.idle(6);
    expect_record("XPR of 1, command in the release cycle", m, 15'(1 << R_XPR), K_ACT, 0, 0, rel);
    gen.device_reset(2);
    gen.idle(1);
    m = mark();
    gen.cmd(K_ACT, 0);
    gen.idle(6);
    expect_no_record("XPR of 1, command one cycle after the release", m);
    // No history across the device reset: a pair of each rule that straddles a
    // device reset is met; the same pair after the release is judged.
    for (int r = 0; r < TB_RULES - 1; r++) begin
      int b = rnd_bank();
      int kind, bank;
      longint at;
      gen.apply(only_rule(r, 20));
      gen.idle(30);
      m = mark();
      from_commands(r, b, other_bank(b));
      gen.device_reset(1);
      gen.cmd(to_kind(r), b);
      gen.idle(6);
      expect_no_record($sformatf("%s pair across a device reset", dcs_rule_name(r)), m);
      gen.idle(30);
      m = mark();
      pair(r, 19, kind, bank, at);
      gen.idle(6);
      expect_record($sformatf("%s pair after the release", dcs_rule_name(r)), m, 15'(1 << r), kind,
                    bank, 19, at);
      gen.idle(30);
    end
  endtask
endclass
// A violation burst under back-pressure overflows the FIFO; one edge has a
// transfer and a push while full (no drop); then the FIFO drains in order.
class tst_fifo_overflow extends dcs_test;
  function new(string n, dcs_vif_t v, int unsigned s);
    super.new(n, v, s);
    need_cover.push_back("OVERFLOW pulse");
    need_cover.push_back("FIFO full");
    need_cover.push_back("transfer and push at one edge while full");
    need_cover.push_back("m_viol_valid held with ready low");
  endfunction

  task body();
    dcs_cfg_t c = only_rule(R_RFC, TB_AGE_MAX);
    int       burst = TB_VIOL_DEPTH + 4;
    int       dropped_per_round = burst - TB_VIOL_DEPTH - 1;
    longint first, before_rfc;
    int m;
    start(c);
    for (int round = 0; round < 3; round++) begin
      int rounds_done = round + 1;
      int kinds[5] = '{K_ACT, K_RD, K_WR, K_PRE, K_RSVD};
      before_rfc = watch.count_of(R_RFC);
      gen.ready_pct = 0;
      gen.cmd(K_REF, 0);
      m = mark();
      // Command i is pushed at the edge ending cycle first+i+2; the FIFO is full
      // after command DEPTH-1, ready is high only at the push of command DEPTH+1.
      for (int i = 0; i < burst; i++) begin
        // Command DEPTH+1 is pushed at the edge that ends cycle first+DEPTH+3.
        gen.ready_pct = i == TB_VIOL_DEPTH + 3 ? 100 : 0;
        gen.cmd(kinds[dcs_ctrl_stim::rnd(5)], rnd_bank());
        if (i == 0) first = gen.k;
      end
      gen.ready_pct = 0;
      gen.idle(6);
      expect_eq("occupancy full", 64'(watch.now.viol_occupancy), 64'(TB_VIOL_DEPTH));
      expect_eq("records dropped", 64'(watch.count_of(CLASS_OVERFLOW_TB)),
                64'(dropped_per_round * rounds_done));
      expect_true("overflow sticky", watch.now.err_sticky[CLASS_OVERFLOW_TB] === 1'b1);
      expect_eq("rule counted for every command", 64'(watch.count_of(R_RFC)),
                64'(before_rfc + burst));
      expect_eq("first error names the rule", 64'(watch.now.first_err_class), 64'(R_RFC));
      gen.ready_pct = 100;
      gen.idle(TB_VIOL_DEPTH + 4);
      // Shown in order: commands 0 .. DEPTH-1, then DEPTH+1.
      expect_eq("records shown", 64'(watch.seen.size() - m), 64'(TB_VIOL_DEPTH + 1));
      for (int i = 0; i < TB_VIOL_DEPTH + 1 && m + i < watch.seen.size(); i++) begin
        int     nth = i < TB_VIOL_DEPTH ? i : TB_VIOL_DEPTH + 1;
        longint pin = first + longint'(nth);
        expect_eq($sformatf("record %0d stamp", i), 64'(watch.seen[m+i].ts),
                  64'(TB_TS_W'(pin - gen.last_rst_k)));
        expect_eq($sformatf("record %0d spacing", i), 64'(watch.seen[m+i].spacing),
                  64'(pin - (first - 1)));
      end
      expect_eq("drained", 64'(watch.now.viol_occupancy), 64'(0));
      gen.idle(TB_AGE_MAX + 2);
    end
  endtask
endclass

// clear_sticky in the S2 cycle of a violation keeps that violation; a clear in
// the cycle after clears it.
class tst_clear_same_cycle extends dcs_test;
  function new(string n, dcs_vif_t v, int unsigned s);
    super.new(n, v, s);
    need_cover.push_back("clear in the cycle of an event");
  endfunction

  task body();
    int unsigned fig = 10;
    dcs_cfg_t    c = only_rule(R_RFC, fig);
    longint      at;
    start(c);
    for (int round = 0; round < 3; round++) begin
      // An earlier violation, so that the clear has something to clear.
      gen.cmd_then(K_REF, 0, 3);
      gen.cmd(K_ACT, 1);
      gen.idle(fig + 4);
      expect_true("earlier violation counted", watch.count_of(R_RFC) >= 1);
      // Violation at pin `at`; clear in cycle at+2 (its S2 cycle).
      gen.cmd_then(K_REF, 0, 4);
      gen.cmd(K_RD, 2 % TB_BANKS);
      at = gen.k;
      gen.idle(1);
      gen.clear();
      gen.idle(1);
      gen.idle(4);
      expect_eq("clear in the S2 cycle: sticky kept", 64'(watch.now.err_sticky), 64'(1 << R_RFC));
      expect_eq("clear in the S2 cycle: counted once", 64'(watch.count_of(R_RFC)), 64'(1));
      expect_eq("clear in the S2 cycle: first error", 64'(watch.now.first_err_valid), 64'(1));
      expect_eq("clear in the S2 cycle: first error stamp", 64'(watch.now.first_err_ts),
                64'(TB_TS_W'(at - gen.last_rst_k)));
      expect_eq("clear in the S2 cycle: first error spacing", 64'(watch.now.first_err_spacing),
                64'(4));
      expect_eq("clear in the S2 cycle: command counted", 64'(watch.now.cmd_count), 64'(1));
      expect_eq("clear in the S2 cycle: smallest spacing", 64'(watch.min_of(R_RFC)), 64'(4));
      gen.idle(fig + 4);
      // Violation at pin `at`; clear in cycle at+3 (after its S2 cycle).
      gen.cmd_then(K_REF, 0, 5);
      gen.cmd(K_WR, 3 % TB_BANKS);
      gen.idle(2);
      gen.clear();
      gen.idle(5);
      expect_eq("clear after the S2 cycle: sticky cleared", 64'(watch.now.err_sticky), 64'(0));
      expect_eq("clear after the S2 cycle: counter cleared", 64'(watch.count_of(R_RFC)), 64'(0));
      expect_eq("clear after the S2 cycle: no first error", 64'(watch.now.first_err_valid), 64'(0));
      expect_eq("clear after the S2 cycle: first error fields 0", 64'({
                watch.now.first_err_class, watch.now.first_err_ts}), 64'(0));
      expect_eq("clear after the S2 cycle: smallest spacing reset", 64'(watch.min_of(R_RFC)),
                64'(TB_AGE_MAX));
      gen.idle(fig + 4);
    end
  endtask
endclass

// cfg_apply in operation: a command in the cycle of the pulse is judged with
// the new figures, one in the cycle before with the old; history, counters and
// the FIFO survive the apply.
class tst_cfg_apply_live extends dcs_test;
  function new(string n, dcs_vif_t v, int unsigned s);
    super.new(n, v, s);
  endfunction

  task body();
    dcs_cfg_t loose = only_rule(R_RCD, 4);
    dcs_cfg_t tight = only_rule(R_RCD, 8);
    int       m;
    longint at, count_before;
    start(loose);
    for (int round = 0; round < 4; round++) begin
      int b = rnd_bank();
      // Tight figure applied with the READ: judged at 8, broken at spacing 5.
      gen.cmd_then(K_ACT, b, 5);
      count_before = watch.count_of(R_RCD);
      m = mark();
      gen.apply(tight);
      gen.cmd(K_RD, b);
      at = gen.k;
      expect_eq("cfg_applied held across a live apply", 64'(watch.now.cfg_applied), 64'(1));
      expect_eq("no cfg_err for a legal figure set", 64'(watch.now.cfg_err), 64'(0));
      gen.idle(6);
      expect_record("apply in the READ's cycle", m, 15'(1 << R_RCD), K_RD, b, 5, at);
      // Loose figure applied one cycle after the READ: still judged at 8.
      gen.idle(10);
      gen.cmd_then(K_ACT, b, 5);
      m = mark();
      gen.cmd(K_RD, b);
      at = gen.k;
      gen.apply(loose);
      gen.idle(6);
      expect_record("apply after the READ", m, 15'(1 << R_RCD), K_RD, b, 5, at);
      // Loose figure in force, pair across the apply: met at 5.
      gen.idle(10);
      gen.apply(tight);
      gen.cmd_then(K_ACT, b, 5);
      m = mark();
      gen.apply(loose);
      gen.cmd(K_WR, b);
      gen.idle(6);
      expect_no_record("pair across an apply judged with the new figure", m);
      expect_eq("counters survive the apply", 64'(watch.count_of(R_RCD)), 64'(count_before + 2));
      gen.idle(10);
    end
    // The apply with a zero figure flags cfg_err from the cycle after the pulse.
    loose.fig[R_RCD] = 0;
    gen.apply(loose);
    gen.idle(1);
    sync();
    expect_eq("cfg_err in the pulse cycle", 64'(watch.now.cfg_err), 64'(0));
    gen.idle(1);
    sync();
    expect_eq("cfg_err after the pulse", 64'(watch.now.cfg_err), 64'(1 << R_RCD));
  endtask
endclass

// Ages saturate at AGE_MAX and still decide a figure of AGE_MAX exactly.
class tst_age_saturation extends dcs_test;
  function new(string n, dcs_vif_t v, int unsigned s);
    super.new(n, v, s);
    need_cover.push_back("saturated age judged against AGE_MAX");
  endfunction

  task body();
    dcs_cfg_t c = only_rule(R_RCD, TB_AGE_MAX);
    int       m;
    longint   at;
    c.en[R_RFC]  = 1;
    c.fig[R_RFC] = TB_AGE_MAX;
    start(c);
    gen.cmd_then(K_ACT, 1, TB_AGE_MAX - 1);
    m = mark();
    gen.cmd(K_RD, 1);
    at = gen.k;
    gen.idle(6);
    expect_record("RCD at AGE_MAX-1", m, 15'(1 << R_RCD), K_RD, 1, TB_AGE_MAX - 1, at);
    gen.cmd_then(K_ACT, 1, TB_AGE_MAX);
    m = mark();
    gen.cmd(K_RD, 1);
    gen.idle(6);
    expect_no_record("RCD at AGE_MAX", m);
    gen.cmd_then(K_ACT, 1, TB_AGE_MAX + 60);
    m = mark();
    gen.cmd(K_WR, 1);
    gen.idle(6);
    expect_no_record("RCD long after, saturated age", m);
    gen.cmd_then(K_REF, 0, TB_AGE_MAX + 3);
    m = mark();
    gen.cmd(K_RSVD, 0);
    gen.idle(6);
    expect_no_record("RFC long after, saturated age", m);
    expect_eq("smallest RCD spacing", 64'(watch.min_of(R_RCD)), 64'(TB_AGE_MAX - 1));
  endtask
endclass

// One command breaking several rules at once: its record carries every rule
// broken and the spacing of the lowest, and the first-error capture names the
// lowest rule, with that record's bank and spacing. RCD is per bank, CCD and
// WTR are not, so a WRITE to another bank sets up CCD and WTR alone.
class tst_first_err_lowest extends dcs_test;
  function new(string n, dcs_vif_t v, int unsigned s);
    super.new(n, v, s);
  endfunction

  task body();
    int fig = 8;
    dcs_cfg_t c = dcs_ctrl_stim::random_cfg(0, 0);
    c.en = 0;
    c.en[R_RCD] = 1;
    c.en[R_CCD] = 1;
    c.en[R_WTR] = 1;
    c.fig[R_RCD] = fig;
    c.fig[R_CCD] = fig;
    c.fig[R_WTR] = fig;
    for (int round = 0; round < 4; round++) begin
      int     bank = rnd_bank();
      int     write_bank = other_bank(bank);
      // Rounds 0 and 2: the READ 5 after its bank's ACTIVATE breaks RCD too.
      bit     with_rcd = (round % 2) == 0;
      int     act_to_wr = with_rcd ? 3 : fig;
      int     m;
      longint at;
      start(c);
      // Every history known and far (AGE_MAX) after the device reset in start().
      gen.cmd_then(K_ACT, bank, act_to_wr);
      gen.cmd_then(K_WR, write_bank, 2);
      m = mark();
      gen.cmd(K_RD, bank);
      at = gen.k;
      gen.idle(6);
      if (with_rcd) begin
        expect_record("RCD, CCD and WTR broken", m, 15'((1 << R_RCD) | (1 << R_CCD) | (1 << R_WTR)),
                      K_RD, bank, act_to_wr + 2, at);
        expect_eq("first error: the lowest rule", 64'(watch.now.first_err_class), 64'(R_RCD));
        expect_eq("first error: RCD's spacing", 64'(watch.now.first_err_spacing),
                  64'(act_to_wr + 2));
      end else begin
        expect_record("CCD and WTR broken", m, 15'((1 << R_CCD) | (1 << R_WTR)), K_RD, bank, 2, at);
        expect_eq("first error: the lowest rule", 64'(watch.now.first_err_class), 64'(R_CCD));
        expect_eq("first error: CCD's spacing", 64'(watch.now.first_err_spacing), 64'(2));
      end
      expect_eq("first error valid", 64'(watch.now.first_err_valid), 64'(1));
      expect_eq("first error: the READ's bank", 64'(watch.now.first_err_bank), 64'(bank));
      expect_eq("first error: the READ's stamp", 64'(watch.now.first_err_ts),
                64'(TB_TS_W'(at - gen.last_rst_k)));
      expect_eq("CCD counted once", 64'(watch.count_of(R_CCD)), 64'(1));
      expect_eq("WTR counted once", 64'(watch.count_of(R_WTR)), 64'(1));
      expect_eq("RCD counted only when broken", 64'(watch.count_of(R_RCD)), 64'(with_rcd));
    end
  endtask
endclass

// Commands judged per clock and the latency from the pins to m_viol_valid.
class tst_rate_latency extends dcs_test;
  function new(string n, dcs_vif_t v, int unsigned s);
    super.new(n, v, s);
  endfunction

  task body();
    dcs_cfg_t c = only_rule(R_RFC, TB_AGE_MAX);
    int       burst = 100;
    longint first, last, cmd_before, pulses_before, shown_at;
    int  kinds   [6] = '{K_ACT, K_RD, K_WR, K_PRE, K_MRW, K_RSVD};
    real rate;
    int  latency;
    start(c);
    gen.ready_pct = 100;
    gen.cmd(K_REF, 0);
    gen.idle(4);
    cmd_before = longint'(watch.now.cmd_count);
    pulses_before = watch.pulse_cycles;
    for (int i = 0; i < burst; i++) begin
      gen.cmd(kinds[dcs_ctrl_stim::rnd(6)], rnd_bank());
      if (i == 0) first = gen.k;
    end
    last = gen.k;
    gen.idle(6);
    shown_at = -1;
    for (longint cyc = first; cyc <= first + 10; cyc++)
      if (shown_at < 0 && watch.at(cyc).m_viol_valid === 1'b1) shown_at = cyc;
    latency = int'(shown_at - first);
    // Every command judged: one pulse cycle and one record per command, in as many clocks.
    rate = real'(watch.pulse_cycles - pulses_before) / real'(last - first + 1);
    $display("rate: %0d commands on %0d consecutive clocks, %0d judged: %0.3f per clock", burst,
             last - first + 1, watch.pulse_cycles - pulses_before, rate);
    $display("latency: %0d cycles from the command on the pins to m_viol_valid (specification: 3)",
             latency);
    expect_eq("commands counted", 64'(watch.now.cmd_count - cmd_before), 64'(burst));
    expect_true("one command judged per clock", rate >= 1.0);
    expect_eq("latency to m_viol_valid", 64'(latency), 64'(3));
    for (longint cyc = first + 3; cyc <= last + 3; cyc++) begin
      dcs_out_t o = watch.at(cyc);
      expect_true($sformatf("a record shown in cycle %0d", cyc),
                  o.m_viol_valid === 1'b1 && o.err_pulse[R_RFC] === 1'b1);
    end
  endtask
endclass

// Random controller traffic with every knob: legal or with injected
// violations, device resets, monitor resets in operation, applies, clears and
// back-pressure. Beside the scoreboard, the pulses of each rule must match
// the verdicts the controller's own log scan predicts.
class tst_random extends dcs_test;
  int unsigned cycles;
  int unsigned idle_pct;
  int unsigned inject_pct;
  int unsigned dev_reset_per_10k;
  int unsigned mon_reset_per_10k;
  int unsigned apply_per_10k;
  int unsigned clear_per_10k;
  bit          expect_none;

  function new(string n, dcs_vif_t v, int unsigned s);
    super.new(n, v, s);
    cycles = 30000;
    idle_pct = 25;
    inject_pct = 0;
    dev_reset_per_10k = 4;
    mon_reset_per_10k = 4;
    apply_per_10k = 8;
    clear_per_10k = 20;
    expect_none = 1;
    watchdog_cycles = 120000;
  endfunction

  task body();
    longint exp_rule        [TB_RULES];
    longint exp_any;
    int     reapply_in = -1;
    start(dcs_ctrl_stim::random_cfg(5, 10));
    for (int unsigned i = 0; i < cycles; i++) begin
      if (i % 200 == 0) begin
        int unsigned pick = dcs_ctrl_stim::rnd(4);
        gen.ready_pct = pick == 0 ? 100 : (pick == 1 ? 70 : (pick == 2 ? 30 : 0));
      end
      if (reapply_in == 0) gen.apply(gen.cfg);
      if (reapply_in >= 0) reapply_in--;
      if (dcs_ctrl_stim::rnd(10000) < dev_reset_per_10k)
        gen.device_reset(1 + dcs_ctrl_stim::rnd(5));
      if (dcs_ctrl_stim::rnd(10000) < mon_reset_per_10k) begin
        gen.begin_mon_reset();
        repeat (1 + dcs_ctrl_stim::rnd(4)) gen.traffic_cycle(idle_pct, inject_pct);
        gen.end_mon_reset();
        reapply_in = int'(dcs_ctrl_stim::rnd(12));
      end
      if (dcs_ctrl_stim::rnd(10000) < apply_per_10k) gen.apply(dcs_ctrl_stim::random_cfg(5, 10));
      if (dcs_ctrl_stim::rnd(10000) < clear_per_10k) gen.clear();
      gen.traffic_cycle(idle_pct, inject_pct);
    end
    gen.ready_pct = 100;
    gen.idle(TB_VIOL_DEPTH + 8);
    gen.expected_pulses(exp_rule, exp_any);
    $display("random: %0d commands issued, %0d break a judged rule", gen.issued_cmds, exp_any);
    for (int r = 0; r < TB_RULES; r++)
      expect_eq($sformatf("%s pulses against the controller's log", dcs_rule_name(r)),
                64'(watch.pulse_count[r]), 64'(exp_rule[r]));
    expect_eq("cycles with a rule pulse", 64'(watch.pulse_cycles), 64'(exp_any));
    if (expect_none) begin
      expect_eq("legal traffic: no violation predicted", 64'(exp_any), 64'(0));
      expect_eq("legal traffic: no record", 64'(watch.seen.size()), 64'(0));
    end else expect_true("injected traffic broke rules", exp_any >= 20);
    expect_true("traffic issued", gen.issued_cmds > longint'(cycles) / 3);
  endtask
endclass

// Disabled rules with a figure of 0 are never flagged: cfg_err is exactly the
// enabled rules with a zero figure, apply after apply; a zero figure on a
// disabled rule leaves the judged rules judged.
class tst_cfg_zero_disabled extends dcs_test;
  function new(string n, dcs_vif_t v, int unsigned s);
    super.new(n, v, s);
    need_cover.push_back("cfg_err");
  endfunction

  task body();
    gen.monitor_reset(4);
    gen.device_reset(2);
    gen.idle(4);
    for (int round = 0; round < 12; round++) begin
      dcs_cfg_t c = dcs_ctrl_stim::random_cfg(0, 0);
      bit [14:0] exp_err = 0;
      int judged_rule = int'(dcs_ctrl_stim::rnd(TB_RULES));
      int off_zero = (judged_rule + 1 + int'(dcs_ctrl_stim::rnd(TB_RULES - 1))) % TB_RULES;
      int m, kind, bank;
      longint at;
      // Random enables, half the figures 0; one rule disabled with a figure of 0
      // in every round. Every rule but judged_rule that keeps a figure has 1,
      // which the pair below meets.
      for (int r = 0; r < TB_RULES; r++) begin
        c.en[r]  = dcs_ctrl_stim::rnd(2) != 0;
        c.fig[r] = dcs_ctrl_stim::rnd(2) != 0 ? 0 : 1;
      end
      c.en[off_zero] = 0;
      c.fig[off_zero] = 0;
      c.en[judged_rule] = 1;
      c.fig[judged_rule] = 12;
      for (int r = 0; r < TB_RULES; r++) exp_err[r] = c.en[r] && c.fig[r] == 0;
      gen.apply(c);
      gen.idle(2);
      sync();
      expect_eq($sformatf("round %0d cfg_err: enabled rules with a zero figure", round),
                64'(watch.now.cfg_err), 64'(exp_err));
      gen.idle(40);
      gen.clear();
      gen.idle(3);
      m = mark();
      pair(judged_rule, 11, kind, bank, at);
      gen.idle(6);
      expect_record($sformatf("round %0d: %s still judged", round, dcs_rule_name(judged_rule)), m,
                    15'(1 << judged_rule), kind, bank, 11, at);
      expect_eq($sformatf("round %0d cfg_err unchanged without an apply", round),
                64'(watch.now.cfg_err), 64'(exp_err));
      gen.idle(30);
    end
  endtask
endclass

// rst_n wins over cfg_apply and clear_sticky at the same edge: an apply in a
// cycle with rst_n low, the last one included, is not taken, so after the
// release nothing is judged and cfg_applied and cfg_err stay 0 until the next
// apply.
class tst_reset_wins_apply extends dcs_test;
  function new(string n, dcs_vif_t v, int unsigned s);
    super.new(n, v, s);
  endfunction

  task body();
    dcs_cfg_t c = only_rule(R_RCD, 10);
    int m, kind, bank;
    longint at;
    // A zero figure on an enabled rule: cfg_err would show a taken apply.
    c.en[R_MRD]  = 1;
    c.fig[R_MRD] = 0;
    start(c);
    for (int round = 0; round < 4; round++) begin
      int lead = int'(dcs_ctrl_stim::rnd(3));
      // A violation before the reset, so that status has something to lose.
      gen.idle(12);
      m = mark();
      pair(R_RCD, 9, kind, bank, at);
      gen.idle(6);
      expect_record($sformatf("round %0d: judged before the reset", round), m, 15'(1 << R_RCD),
                    kind, bank, 9, at);
      // Monitor reset; the apply and a clear in its last cycle (rounds 0, 1) or
      // in an earlier one (rounds 2, 3).
      gen.begin_mon_reset();
      gen.idle(1 + lead);
      gen.apply(c);
      gen.clear();
      gen.idle(1);
      if (round >= 2) gen.idle(1 + lead);
      gen.end_mon_reset();
      gen.idle(1);
      sync();
      expect_eq($sformatf("round %0d: cfg_applied after the release", round),
                64'(watch.now.cfg_applied), 64'(0));
      expect_eq($sformatf("round %0d: cfg_err after the release", round), 64'(watch.now.cfg_err),
                64'(0));
      // Nothing judged before the first apply after the reset.
      gen.idle(4);
      m = mark();
      pair(R_RCD, 1, kind, bank, at);
      gen.idle(6);
      expect_no_record($sformatf("round %0d: nothing judged before an apply", round), m);
      expect_eq($sformatf("round %0d: no error class raised", round), 64'(watch.now.err_sticky),
                64'(0));
      // The next apply is taken: the same pair is judged.
      gen.apply(c);
      gen.idle(2);
      sync();
      expect_eq($sformatf("round %0d: cfg_applied after an apply", round),
                64'(watch.now.cfg_applied), 64'(1));
      expect_eq($sformatf("round %0d: cfg_err after an apply", round), 64'(watch.now.cfg_err),
                64'(1 << R_MRD));
      gen.idle(12);
      m = mark();
      pair(R_RCD, 1, kind, bank, at);
      gen.idle(6);
      expect_record($sformatf("round %0d: judged after the apply", round), m, 15'(1 << R_RCD), kind,
                    bank, 1, at);
    end
  endtask
endclass

// Every counter stops at 2**CNT_W-1 and the time stamp wraps: more than
// 2**CNT_W commands in a row each break RFC against a REFRESH in the last
// 64 cycles, under back-pressure so every record after the FIFO fills is
// dropped; then, past the stamp's wrap, a drained FIFO shows a record whose
// stamp is the pin cycle modulo 2**TS_W.
class tst_count_saturation extends dcs_test;
  function new(string n, dcs_vif_t v, int unsigned s);
    super.new(n, v, s);
    watchdog_cycles = 4 * (1 << TB_CNT_W);
    need_cover.push_back("OVERFLOW pulse");
  endfunction

  task body();
    longint cnt_max = (longint'(1) << TB_CNT_W) - 1;
    dcs_cfg_t c = only_rule(R_RFC, TB_AGE_MAX);
    int kinds[6] = '{K_ACT, K_RD, K_WR, K_PRE, K_MRW, K_RSVD};
    longint burst = (longint'(1) << TB_CNT_W) + 32;
    int m;
    longint at;
    start(c);
    gen.ready_pct = 0;
    // Command 0 is a REFRESH against the device reset (long ago, met); every
    // later one comes within 64 cycles of a REFRESH and breaks RFC.
    for (longint i = 0; i < burst; i++)
      gen.cmd(i % 64 == 0 ? K_REF : kinds[dcs_ctrl_stim::rnd(6)], rnd_bank());
    gen.idle(6);
    expect_eq("cmd_count saturated", 64'(watch.now.cmd_count), 64'(cnt_max));
    expect_eq("RFC counter saturated", 64'(watch.count_of(R_RFC)), 64'(cnt_max));
    expect_eq("OVERFLOW counter saturated", 64'(watch.count_of(CLASS_OVERFLOW_TB)), 64'(cnt_max));
    expect_eq("sticky flags", 64'(watch.now.err_sticky),
              64'((1 << R_RFC) | (1 << CLASS_OVERFLOW_TB)));
    expect_eq("FIFO full", 64'(watch.now.viol_occupancy), 64'(TB_VIOL_DEPTH));
    // Saturated counters hold while more events come.
    gen.cmd(K_REF, 0);
    gen.cmd(K_ACT, 1);
    gen.idle(6);
    expect_eq("cmd_count holds at saturation", 64'(watch.now.cmd_count), 64'(cnt_max));
    expect_eq("RFC counter holds at saturation", 64'(watch.count_of(R_RFC)), 64'(cnt_max));
    // Drain, clear, and one violation past the stamp's wrap.
    gen.ready_pct = 100;
    gen.idle(TB_VIOL_DEPTH + 4);
    gen.clear();
    gen.idle(TB_AGE_MAX + 4);
    gen.cmd_then(K_REF, 0, 3);
    m = mark();
    gen.cmd(K_RD, 2);
    at = gen.k;
    gen.idle(6);
    expect_true("the stamp has wrapped", at - gen.last_rst_k > (longint'(1) << TB_TS_W));
    expect_record("record past the stamp's wrap", m, 15'(1 << R_RFC), K_RD, 2, 3, at);
    expect_eq("first error stamp past the wrap", 64'(watch.now.first_err_ts),
              64'(TB_TS_W'(at - gen.last_rst_k)));
    expect_eq("counter after the clear", 64'(watch.count_of(R_RFC)), 64'(1));
    expect_eq("cmd_count after the clear", 64'(watch.now.cmd_count), 64'(2));
  endtask
endclass

function automatic dcs_test dcs_make_test(string name, dcs_vif_t vif, int unsigned seed);
  tst_random t;
  case (name)
    "rule_edges": begin
      tst_rule_edges x = new(name, vif, seed);
      return x;
    end
    "rule_disabled": begin
      tst_rule_disabled x = new(name, vif, seed);
      return x;
    end
    "faw_window": begin
      tst_faw_window x = new(name, vif, seed);
      return x;
    end
    "prea_all_banks": begin
      tst_prea_all_banks x = new(name, vif, seed);
      return x;
    end
    "late_attach": begin
      tst_late_attach x = new(name, vif, seed);
      return x;
    end
    "dev_reset_xpr": begin
      tst_dev_reset_xpr x = new(name, vif, seed);
      return x;
    end
    "fifo_overflow": begin
      tst_fifo_overflow x = new(name, vif, seed);
      return x;
    end
    "clear_same_cycle": begin
      tst_clear_same_cycle x = new(name, vif, seed);
      return x;
    end
    "cfg_apply_live": begin
      tst_cfg_apply_live x = new(name, vif, seed);
      return x;
    end
    "age_saturation": begin
      tst_age_saturation x = new(name, vif, seed);
      return x;
    end
    "rate_latency": begin
      tst_rate_latency x = new(name, vif, seed);
      return x;
    end
    "first_err_lowest": begin
      tst_first_err_lowest x = new(name, vif, seed);
      return x;
    end
    "cfg_zero_disabled": begin
      tst_cfg_zero_disabled x = new(name, vif, seed);
      return x;
    end
    "reset_wins_apply": begin
      tst_reset_wins_apply x = new(name, vif, seed);
      return x;
    end
    "count_saturation": begin
      tst_count_saturation x = new(name, vif, seed);
      return x;
    end
    "random_legal": begin
      t = new(name, vif, seed);
      return t;
    end
    "random_inject": begin
      t = new(name, vif, seed);
      t.inject_pct = 6;
      t.expect_none = 0;
      t.dev_reset_per_10k = 2;
      t.mon_reset_per_10k = 0;
      return t;
    end
    "random_attach": begin
      t = new(name, vif, seed);
      t.inject_pct = 4;
      t.expect_none = 0;
      t.dev_reset_per_10k = 20;
      t.mon_reset_per_10k = 25;
      t.apply_per_10k = 20;
      t.clear_per_10k = 40;
      return t;
    end
    default: return null;
  endcase
endfunction
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on DECLFILENAME */
