// Tests of the top-level bench. Each drives the auditor through the controller
// model while the scoreboard compares every output with the reference model;
// each also checks its own cases on the pins, with expected values worked out
// from the specification's rules, and a watcher holds the controller's own
// debt and banks against what the auditor shows.

// Several classes share this file, and their members are reached through
// handles, which the lint's used-signal analysis does not follow.
/* verilator lint_off DECLFILENAME */
/* verilator lint_off UNUSEDSIGNAL */
// Figures of the specification are int, pin cycles and counts longint: the checks
// widen them on purpose.
/* verilator lint_off WIDTHEXPAND */

class dra_test;
  string name;
  int unsigned seed;
  dra_vif_t vif;
  dra_scoreboard sb;
  dra_ctrl gen;
  dra_coverage cov;
  dra_setting_t start_setting;
  longint watchdog_cycles;
  int unsigned own_checks;
  int unsigned own_fails;
  // Watcher.
  longint edge_count;
  longint first_reset_edge;
  longint n_sound_checks;
  longint n_view_checks;
  longint n_open_pulse_checks;
  int unsigned watch_fails;
  longint pulses_seen[4];
  bit legal_only;  // OVERDUE, EXCESS and BANK_OPEN must never be raised
  bit need_sound;  // the run must hold the controller's debt against the bounds
  bit need_class[4];  // each class that must be raised in the run

  function new(string test_name, dra_vif_t test_vif, int unsigned test_seed);
    name = test_name;
    vif = test_vif;
    seed = test_seed;
    start_setting = dra_ctrl::setting(0, 8, 8, 8);
    watchdog_cycles = 400000;
    own_checks = 0;
    own_fails = 0;
    edge_count = 0;
    first_reset_edge = -1;
    n_sound_checks = 0;
    n_view_checks = 0;
    n_open_pulse_checks = 0;
    watch_fails = 0;
    foreach (pulses_seen[c]) pulses_seen[c] = 0;
    legal_only = 0;
    need_sound = 0;
    foreach (need_class[c]) need_class[c] = 0;
  endfunction

  virtual function void configure();
  endfunction

  virtual task body();
  endtask

  // The last cycles before the end-of-test checks.
  virtual task finale();
    settle(4);
  endtask

  // ------------------------------------------------------------ checking

  function void expect_eq(string what, longint got, longint exp);
    own_checks++;
    if (got != exp) begin
      own_fails++;
      $display("[%0d] CHECK FAILED %s: expected %0d got %0d", gen.k, what, exp, got);
    end
  endfunction

  function void expect_bits(string what, logic [63:0] got, logic [63:0] exp);
    own_checks++;
    if (got !== exp) begin
      own_fails++;
      $display("[%0d] CHECK FAILED %s: expected 0x%0h got 0x%0h", gen.k, what, exp, got);
    end
  endfunction

  static function int sgn(logic [TB_DEBT_W-1:0] value);
    return int'($signed(value));
  endfunction

  // Outputs that show the S1 cycle of the command on the pins in cycle n.
  function dra_out_t after_pin(longint n);
    dra_out_t none;
    if (!sb.shown.exists(n + 2)) begin
      own_checks++;
      own_fails++;
      $display("[%0d] CHECK FAILED outputs of pin cycle %0d not sampled", gen.k, n);
      none = '{default: 'x};
      return none;
    end
    return sb.shown[n+2];
  endfunction

  // Outputs sampled at edge e (the cycle that ends at e).
  function dra_out_t in_cycle(longint e);
    dra_out_t none;
    if (!sb.shown.exists(e)) begin
      own_checks++;
      own_fails++;
      $display("[%0d] CHECK FAILED outputs of cycle %0d not sampled", gen.k, e);
      none = '{default: 'x};
      return none;
    end
    return sb.shown[e];
  endfunction

  function void expect_bounds(string what, longint pin, int lo, int hi);
    dra_out_t o = after_pin(pin);
    expect_bits({what, ": debt_valid"}, 64'(o.debt_valid), 64'(1));
    expect_eq({what, ": debt_lo"}, sgn(o.debt_lo), lo);
    expect_eq({what, ": debt_hi"}, sgn(o.debt_hi), hi);
    expect_bits({what, ": debt_exact"}, 64'(o.debt_exact), 64'(lo == hi));
  endfunction

  // The class pulses shown for pin cycles from..to: exactly at the listed ones.
  function void expect_pulses(string what, int cls, longint from, longint to, longint at[$]);
    for (longint n = from; n <= to; n++) begin
      dra_out_t o = after_pin(n);
      bit       exp = 0;
      foreach (at[i]) if (at[i] == n) exp = 1;
      own_checks++;
      if (o.err_pulse[cls] !== exp) begin
        own_fails++;
        $display("[%0d] CHECK FAILED %s: class %0d pulse for pin cycle %0d expected %0d got %0b",
                 gen.k, what, cls, n, exp, o.err_pulse[cls]);
      end
    end
  endfunction

  // The stamp of the S1 cycle of the command on the pins in cycle n.
  function longint stamp_of_pin(longint n);
    return (n - gen.last_mon_reset_pin) % RM_TS_MOD;
  endfunction

  // ------------------------------------------------------------ flow

  // Block and device in reset, the setting applied in a device reset cycle,
  // then the device released: the debt is exact from the release on. The
  // next pin cycle driven is the first with the device out of reset.
  task exact_start(dra_setting_t s, int cycles = 3);
    repeat (cycles) gen.drive(RM_K_DESELECT, 0, 1, 1);
    gen.arm_apply(s);
    gen.dev_reset(3);
  endtask

  // The start of service after a device reset: an ACTIVATE (bank 0), then its
  // PRECHARGE in the next cycle, which is the first tick; returns that cycle.
  task start_by_activate(output longint first_tick);
    gen.act(0);
    first_tick = gen.last_pin + 1;
    gen.pre(0);
  endtask

  static function int min_int(int a, int b);
    return a < b ? a : b;
  endfunction

  // The device running under random legal traffic while the block is held in
  // reset, then the block released: a late attach. No apply yet. The
  // controller is in service by then.
  task late_start(int traffic = 200);
    gen.dev_reset(3);
    gen.hold_mon_reset = 1;
    gen.run_random(traffic);
    while (gen.in_init || gen.in_dev_reset) gen.run_random(1);
    gen.hold_mon_reset = 0;
  endtask

  // Enough cycles for the outputs of the last pin cycle driven to be sampled.
  task settle(int cycles = 4);
    gen.idle(cycles);
  endtask

  // The latest pin cycle whose outputs have been sampled for sure.
  function longint done_pin();
    return gen.k - 3;
  endfunction

  function void fail(string why);
    $display("TEST FAILED: %s seed=%0d %s", name, seed, why);
    sb.print_summary();
    $fatal(1, "TEST FAILED: %s", name);
  endfunction

  task watchdog();
    repeat (int'(watchdog_cycles)) @(posedge vif.clk);
    fail($sformatf("watchdog: no end after %0d cycles", watchdog_cycles));
  endtask

  function void watch_error(string msg);
    watch_fails++;
    if (watch_fails <= 10) $display("[%0d] WATCH FAILED %s", edge_count, msg);
  endfunction

  // At every edge: the outputs against what the controller knows of itself
  // two pin cycles earlier (the cycle whose S1 the outputs show).
  task watch();
    forever begin
      dra_out_t   o;
      dra_truth_t t;
      longint     pin;
      @(posedge vif.clk);
      edge_count++;
      if (vif.rst_n === 1'b0) begin
        if (first_reset_edge < 0) first_reset_edge = edge_count;
        continue;
      end
      if (first_reset_edge < 0 || edge_count < first_reset_edge + 2) continue;
      o = sb.sample_outputs();
      foreach (pulses_seen[c]) if (o.err_pulse[c] === 1'b1) pulses_seen[c]++;
      pin = edge_count - 2;
      if (!gen.truth.exists(pin)) continue;
      t = gen.truth[pin];
      if (o.debt_valid === 1'b1 && o.debt_waiting === 1'b0) begin
        // Each bound holds the debt of a controller legal on its side; an
        // unknown bound holds every debt.
        if (t.sound_lo && sgn(o.debt_lo) != RM_LO_UNKNOWN) begin
          n_sound_checks++;
          if (t.debt < sgn(o.debt_lo) - 1)
            watch_error($sformatf(
                        "controller debt %0d after pin cycle %0d below debt_lo - 1 = %0d",
                        t.debt,
                        pin,
                        sgn(
                            o.debt_lo
                        ) - 1
                        ));
        end
        if (t.sound_hi && sgn(o.debt_hi) != RM_HI_UNKNOWN) begin
          n_sound_checks++;
          if (t.debt > sgn(o.debt_hi))
            watch_error($sformatf(
                        "controller debt %0d after pin cycle %0d above debt_hi = %0d",
                        t.debt,
                        pin,
                        sgn(
                            o.debt_hi
                        )
                        ));
        end
        if (t.sound && (o.err_pulse[RM_OVERDUE] !== 1'b0 || o.err_pulse[RM_EXCESS] !== 1'b0))
          watch_error($sformatf("a debt error for pin cycle %0d of a legal controller", pin));
      end
      if (o.err_pulse[RM_BANK_OPEN] === 1'b1) begin
        n_open_pulse_checks++;
        if (!t.ref_open)
          watch_error($sformatf(
                      "BANK_OPEN for pin cycle %0d: the controller had every bank closed", pin));
      end
      for (int b = 0; b < TB_BANKS; b++) begin
        if (o.bank_open[b] === 1'b1) begin
          n_view_checks++;
          if (!t.open[b])
            watch_error($sformatf("bank %0d shown OPEN, closed at the controller", b));
        end else if (o.bank_unknown[b] === 1'b0) begin
          n_view_checks++;
          if (t.open[b]) watch_error($sformatf("bank %0d shown CLOSED, open at the controller", b));
        end
      end
    end
  endtask

  task run();
    void'($urandom(seed == 0 ? 32'd1 : seed));
    configure();
    gen = new(vif, start_setting);
    sb = new(vif);
    cov = new();
    sb.cov = cov;
    fork
      sb.run();
      watch();
      watchdog();
    join_none
    $display("[0] test %s seed %0d", name, seed);
    body();
    finale();
    finish();
  endtask

  function void finish();
    string why;
    sb.print_summary();
    cov.print_summary();
    $display(
        "stimulus: %0d cycles, %0d REFRESH, %0d ACTIVATE, %0d device resets, %0d block resets, %0d applies (%0d invalid, %0d mode changes), %0d clears, %0d skips, %0d pull-ins, %0d open refreshes, %0d illegal controller cycles",
        gen.k, gen.n_cmds[RM_K_REFRESH], gen.n_cmds[RM_K_ACTIVATE], gen.n_dev_resets,
        gen.n_mon_resets, gen.n_applies, gen.n_bad_applies, gen.n_mode_changes, gen.n_clears,
        gen.n_skips, gen.n_pulls, gen.n_open_refs, gen.n_illegal_cycles);
    $display(
        "watcher: %0d debt checks against the controller, %0d bank checks, %0d BANK_OPEN checks, %0d failed; pulses OVERDUE=%0d EXCESS=%0d BANK_OPEN=%0d CONFIG=%0d",
        n_sound_checks, n_view_checks, n_open_pulse_checks, watch_fails, pulses_seen[RM_OVERDUE],
        pulses_seen[RM_EXCESS], pulses_seen[RM_BANK_OPEN], pulses_seen[RM_CONFIG]);
    $display("test checks: %0d evaluated, %0d failed", own_checks, own_fails);
    why = "";
    if (sb.checks() == 0) why = {why, " the scoreboard compared nothing;"};
    if (sb.unchecked_groups() != "")
      why = {why, " output groups never compared:", sb.unchecked_groups(), ";"};
    if (sb.errors() != 0) why = {why, $sformatf(" %0d scoreboard mismatches;", sb.errors())};
    if (own_fails != 0) why = {why, $sformatf(" %0d test checks failed;", own_fails)};
    if (watch_fails != 0) why = {why, $sformatf(" %0d watcher checks failed;", watch_fails)};
    if (need_sound && n_sound_checks == 0)
      why = {why, " the controller's debt was never held against the bounds;"};
    if (legal_only && (pulses_seen[0] + pulses_seen[1] + pulses_seen[2]) != 0)
      why = {why, " a legal controller was reported;"};
    if (legal_only && gen.n_illegal_cycles != 0)
      why = {why, " the legal controller left its own limits (stimulus defect);"};
    foreach (need_class[c])
    if (need_class[c] && pulses_seen[c] == 0)
      why = {why, $sformatf(" class %0d was never raised;", c)};
    if (why != "") fail(why);
    $display("TEST PASSED: %s seed=%0d checks=%0d", name, seed,
             sb.checks() + own_checks + n_sound_checks + n_view_checks);
    $finish;
  endfunction
endclass

// ------------------------------------------------------------------ tests

// After a device reset and an ACTIVATE no REFRESH until the least debt is at
// lim_hi (P + 1), then one REFRESH per interval: no error. Then, from a new
// device reset, one tick more without a REFRESH: OVERDUE at that tick, lo set
// to lim_hi and hi unknown, and again one interval later.
class tst_postpone_limit extends dra_test;
  int period;
  int postpone;

  function new(string test_name, dra_vif_t test_vif, int unsigned test_seed);
    super.new(test_name, test_vif, test_seed);
  endfunction

  function void configure();
    period = 2 + int'(dra_ctrl::rnd(11));
    postpone = seed % 2 == 1 ? 8 : int'(dra_ctrl::rnd(9));
    start_setting = dra_ctrl::setting(0, period, postpone, int'(dra_ctrl::rnd(9)));
  endfunction

  task body();
    longint first_tick;
    longint ticks      [$];
    longint overdue_at;
    int     width;
    $display("interval %0d, postponement limit %0d", period, postpone);
    width = postpone >= 1 ? 1 : 0;
    // At the limit.
    exact_start(start_setting);
    start_by_activate(first_tick);
    gen.idle(postpone * period);
    for (int i = 0; i < 3; i++) begin
      gen.refresh();
      gen.idle(period - 1);
    end
    settle();
    for (int j = 0; j <= postpone; j++)
      expect_bounds($sformatf("tick %0d of the service", j), first_tick + j * period, j + 1,
                    min_int(j + 1 + width, postpone + 1));
    expect_bounds("at the limit", first_tick + postpone * period, postpone + 1, postpone + 1);
    expect_pulses("at the limit", RM_OVERDUE, first_tick, done_pin(), ticks);
    begin
      dra_out_t o = after_pin(done_pin());
      expect_bits("no error at the limit", 64'(o.err_sticky), 64'(0));
    end
    // One tick beyond.
    gen.dev_reset(2);
    gen.idle(3);
    start_by_activate(first_tick);
    gen.idle((postpone + 2) * period);
    gen.refresh();
    gen.idle(period);
    settle();
    overdue_at = first_tick + (postpone + 1) * period;
    ticks = '{overdue_at, overdue_at + period};
    expect_pulses("one refresh beyond", RM_OVERDUE, first_tick - 4, done_pin(), ticks);
    begin
      dra_out_t o = after_pin(done_pin());
      expect_eq("overdue_count", longint'(o.overdue_count), 2);
      expect_bits("first_err_valid", 64'(o.first_err_valid), 64'(1));
      expect_eq("first_err_class", longint'(o.first_err_class), RM_OVERDUE);
      expect_eq("first_err_lo", sgn(o.first_err_lo), postpone + 2);
      expect_eq("first_err_hi", sgn(o.first_err_hi), postpone + 2);
      expect_eq("first_err_ts", longint'(o.first_err_ts), stamp_of_pin(overdue_at));
      expect_eq("worst_debt after a reported OVERDUE", sgn(o.worst_debt), postpone + 2);
    end
    expect_bounds("lo at the limit, hi unknown after the report", overdue_at, postpone + 1,
                  RM_HI_UNKNOWN);
  endtask
endclass

// After a device reset and an ACTIVATE, REFRESHes until the greatest debt is
// lim_lo (-I): no error; one more REFRESH: EXCESS, hi set to lim_lo and lo
// unknown, and again at the next.
class tst_pullin_limit extends dra_test;
  int pullin;
  int postpone;
  int period;

  function new(string test_name, dra_vif_t test_vif, int unsigned test_seed);
    super.new(test_name, test_vif, test_seed);
  endfunction

  function void configure();
    pullin = seed % 2 == 1 ? 8 : int'(dra_ctrl::rnd(9));
    postpone = int'(dra_ctrl::rnd(9));
    period = pullin + 10 + int'(dra_ctrl::rnd(8));
    start_setting = dra_ctrl::setting(0, period, postpone, pullin);
  endfunction

  task body();
    longint first_tick;
    longint reach;
    longint refs       [$];
    longint none       [$];
    int     top;
    $display("interval %0d, pull-in limit %0d, postponement limit %0d", period, pullin, postpone);
    exact_start(start_setting);
    start_by_activate(first_tick);
    // After the first tick (1, 1 + w), w = 1 unless P = 0; each REFRESH takes one.
    top = 1 + (postpone >= 1 ? 1 : 0);
    repeat (top + pullin) gen.refresh();
    reach = gen.last_pin;
    settle();
    expect_bounds("pulled in to the limit", reach, -pullin, -pullin);
    expect_pulses("pulled in to the limit", RM_EXCESS, first_tick - 4, done_pin(), none);
    refs.push_back(gen.last_pin + 1);
    gen.refresh();
    refs.push_back(gen.last_pin + 1);
    gen.refresh();
    settle();
    expect_pulses("one beyond", RM_EXCESS, first_tick - 4, done_pin(), refs);
    begin
      dra_out_t o = after_pin(done_pin());
      expect_eq("excess_count", longint'(o.excess_count), 2);
      expect_eq("first_err_class", longint'(o.first_err_class), RM_EXCESS);
      expect_eq("first_err_lo", sgn(o.first_err_lo), -pullin - 1);
      expect_eq("first_err_hi", sgn(o.first_err_hi), -pullin - 1);
      expect_eq("first_err_ts", longint'(o.first_err_ts), stamp_of_pin(refs[0]));
    end
    expect_bounds("hi at the limit, lo unknown after the report", refs[1], RM_LO_UNKNOWN, -pullin);
    // The next tick starts afresh from the limit; lo stays unknown.
    gen.idle(period);
    settle();
    expect_bounds("tick after the report", first_tick + period, RM_LO_UNKNOWN, -pullin + 1);
  endtask
endclass

// Each fine-granularity mode: the tick period is the interval shifted, both
// limits are multiplied by the factor, and both errors come at the scaled
// figures; the service starts by an ACTIVATE for the overdue case and by a
// REFRESH for the pull-in case.
class tst_fgr_modes extends dra_test;
  function new(string test_name, dra_vif_t test_vif, int unsigned test_seed);
    super.new(test_name, test_vif, test_seed);
  endfunction

  task body();
    for (int mode = 0; mode < 3; mode++) begin
      int           interval = 4 * (2 + int'(dra_ctrl::rnd(4)));
      int           post = 1 + int'(dra_ctrl::rnd(3));
      int           pull = 1 + int'(dra_ctrl::rnd(3));
      int           factor = 1 << mode;
      int           t = interval >> mode;
      int           p = post * factor;
      int           i = pull * factor;
      dra_setting_t s = dra_ctrl::setting(mode, interval, post, pull);
      longint       first_tick;
      longint       at                                                [$];
      string        tag;
      tag = $sformatf("mode %0dx", factor);
      $display("%s: interval %0d (T=%0d), limits %0d/%0d (P=%0d, I=%0d)", tag, interval, t, post,
               pull, p, i);
      exact_start(s);
      start_by_activate(first_tick);
      gen.idle((p + 1) * t + 1);
      settle();
      for (int j = 0; j <= p; j++) begin
        expect_bounds($sformatf("%s tick %0d", tag, j), first_tick + j * t, j + 1, min_int(
                      j + 2, p + 1));
        if (j > 0)
          expect_bounds($sformatf("%s before tick %0d", tag, j), first_tick + j * t - 1, j, min_int(
                        j + 1, p + 1));
      end
      at = '{first_tick + (p + 1) * t};
      expect_pulses({tag, " OVERDUE at the scaled limit"}, RM_OVERDUE, first_tick,
                    first_tick + (p + 1) * t + 1, at);
      // Pull-in: the service starts by a REFRESH, (-1, 0); then a REFRESH every
      // cycle; a tick and a REFRESH cancel.
      gen.dev_reset(2);
      gen.idle(2);
      begin
        longint s_pin = gen.last_pin + 1;
        int     hi = 0;
        longint n;
        longint reach;
        gen.refresh();
        n = s_pin + 1;
        while (hi > -i) begin
          hi += ((n - (s_pin + 1)) % t == 0) ? 0 : -1;
          gen.refresh();
          n++;
        end
        reach = n - 1;
        // One more, on a cycle without a tick.
        while ((n - (s_pin + 1)) % t == 0) begin
          gen.refresh();
          n++;
        end
        at = '{n};
        gen.refresh();
        settle();
        expect_bounds({tag, " started by a REFRESH"}, s_pin, -1, 0);
        expect_bounds({tag, " pulled in to the scaled limit"}, reach, -i, -i);
        expect_pulses({tag, " EXCESS one beyond the scaled limit"}, RM_EXCESS, s_pin, n, at);
      end
    end
  endtask
endclass

// ACTIVATE then REFRESH: BANK_OPEN, the lowest OPEN bank captured, the banks
// UNKNOWN afterwards; then EXCESS and BANK_OPEN in one REFRESH.
class tst_refresh_bank_open extends dra_test;
  function new(string test_name, dra_vif_t test_vif, int unsigned test_seed);
    super.new(test_name, test_vif, test_seed);
    start_setting = dra_ctrl::setting(0, 40, 8, 2);
  endfunction

  task body();
    int     b_high;
    int     b_low;
    longint ref_pin;
    longint at      [$];
    exact_start(start_setting);
    gen.pall();
    b_low  = int'(dra_ctrl::rnd(TB_BANKS - 1));
    b_high = b_low + 1 + int'(dra_ctrl::rnd(TB_BANKS - 1 - b_low));
    gen.act(b_high);
    gen.act(b_low);
    ref_pin = gen.last_pin + 1;
    gen.refresh();
    settle();
    at = '{ref_pin};
    expect_pulses("REFRESH with banks open", RM_BANK_OPEN, ref_pin - 3, done_pin(), at);
    begin
      dra_out_t o = after_pin(ref_pin);
      dra_out_t prior = after_pin(ref_pin - 1);
      expect_bits("both banks OPEN before the REFRESH", 64'(prior.bank_open),
                  64'((TB_BANKS'(1) << b_high) | (TB_BANKS'(1) << b_low)));
      expect_eq("first_err_class", longint'(o.first_err_class), RM_BANK_OPEN);
      expect_eq("first_err_bank: the lowest OPEN bank", longint'(o.first_err_bank), b_low);
      expect_bits("no bank OPEN after the REFRESH", 64'(o.bank_open), 64'(0));
      expect_bits("the open banks UNKNOWN after the REFRESH", 64'(o.bank_unknown),
                  64'((TB_BANKS'(1) << b_high) | (TB_BANKS'(1) << b_low)));
      expect_eq("bank_open_count", longint'(o.bank_open_count), 1);
    end
    // Pull in to the limit, then a REFRESH with a bank open beyond it.
    gen.arm_clear();
    gen.pall();
    gen.refresh();
    gen.refresh();
    gen.refresh();
    gen.act(TB_BANKS - 1);
    ref_pin = gen.last_pin + 1;
    gen.refresh();
    settle();
    begin
      dra_out_t o = after_pin(ref_pin);
      expect_bits("EXCESS and BANK_OPEN in one cycle", 64'(o.err_pulse), 64'(4'b0110));
      expect_eq("capture takes the lower code", longint'(o.first_err_class), RM_EXCESS);
      expect_eq("first_err_bank 0 for EXCESS", longint'(o.first_err_bank), 0);
    end
  endtask
endclass

// After a late attach a REFRESH with banks UNKNOWN (none OPEN) is not judged;
// after PRECHARGE_ALL and ACTIVATE it is. Before any apply nothing is judged.
class tst_refresh_banks_unknown extends dra_test;
  function new(string test_name, dra_vif_t test_vif, int unsigned test_seed);
    super.new(test_name, test_vif, test_seed);
    start_setting = dra_ctrl::setting(0, 20, 8, 8);
  endfunction

  task body();
    longint ref_pin;
    longint none    [$];
    longint at      [$];
    int     b;
    late_start(300);
    gen.idle(1);
    ref_pin = gen.last_pin + 1;
    gen.pall();
    gen.act(1);
    gen.refresh();
    settle();
    expect_pulses("not applied: nothing judged", RM_BANK_OPEN, ref_pin, done_pin(), none);
    gen.mon_reset(2);
    gen.apply(start_setting);
    ref_pin = gen.last_pin + 1;
    gen.refresh();
    b = int'(dra_ctrl::rnd(TB_BANKS));
    gen.pre(b);
    gen.refresh();
    settle();
    expect_pulses("REFRESH with banks UNKNOWN", RM_BANK_OPEN, ref_pin - 1, done_pin(), none);
    begin
      dra_out_t o = after_pin(ref_pin + 2);
      logic [TB_BANKS-1:0] others = ~(TB_BANKS'(1) << b);
      expect_bits("one bank CLOSED, the rest UNKNOWN", 64'(o.bank_unknown), 64'(others));
      expect_bits("no bank OPEN", 64'(o.bank_open), 64'(0));
    end
    gen.pall();
    gen.act(b);
    ref_pin = gen.last_pin + 1;
    gen.refresh();
    settle();
    at = '{ref_pin};
    expect_pulses("REFRESH with a bank OPEN", RM_BANK_OPEN, ref_pin - 2, done_pin(), at);
    expect_eq("first_err_bank", longint'(after_pin(ref_pin).first_err_bank), b);
  endtask
endclass

// The worked example of the specification, cycle by cycle, then its OVERDUE
// mirror and the same controller after a device reset.
class tst_late_attach_narrowing extends dra_test;
  function new(string test_name, dra_vif_t test_vif, int unsigned test_seed);
    super.new(test_name, test_vif, test_seed);
    start_setting = dra_ctrl::setting(0, 4, 2, 2);
  endfunction

  task body();
    // From the EXCESS of cycle 11 on lo is unknown: its marker.
    int lo_after[14] = '{
        -2,
        -1,
        -2,
        -2,
        -2,
        -1,
        -2,
        -2,
        -2,
        -1,
        -2,
        RM_LO_UNKNOWN,
        RM_LO_UNKNOWN,
        RM_LO_UNKNOWN
    };
    int hi_after[14] = '{2, 3, 2, 1, 0, 1, 0, -1, -2, -1, -2, -2, -2, -1};
    bit is_ref[14] = '{0, 0, 1, 1, 1, 0, 1, 1, 1, 0, 1, 1, 0, 0};
    longint a;
    longint at[$];
    late_start(200);
    // The first S1 cycle after the release judges a command of the traffic:
    // close every bank so that only the debt is judged.
    gen.idle(1);
    gen.pall();
    gen.idle(1);
    // S1 cycle 0 is the pin cycle of the apply; S1 cycle s judges pin a + s - 1.
    a = gen.last_pin + 1;
    gen.arm_apply(start_setting);
    gen.idle(1);
    for (int s = 2; s < 14; s++) begin
      if (is_ref[s]) gen.refresh();
      else gen.idle(1);
    end
    settle();
    for (int s = 0; s < 14; s++) begin
      dra_out_t o = in_cycle(a + s + 1);
      expect_eq($sformatf("worked example: lo after S1 cycle %0d", s), sgn(o.debt_lo), lo_after[s]);
      expect_eq($sformatf("worked example: hi after S1 cycle %0d", s), sgn(o.debt_hi), hi_after[s]);
      expect_bits($sformatf("worked example: exact after S1 cycle %0d", s), 64'(o.debt_exact),
                  64'(s >= 8 && s <= 10));
      expect_bits($sformatf("worked example: EXCESS pulse in cycle %0d", a + s + 1),
                  64'(o.err_pulse[RM_EXCESS]), 64'(s == 11));
    end
    begin
      dra_out_t o = in_cycle(a + 14);
      expect_eq("worked example: first_err_class", longint'(o.first_err_class), RM_EXCESS);
      expect_eq("worked example: first_err_lo", sgn(o.first_err_lo), -3);
      expect_eq("worked example: first_err_hi", sgn(o.first_err_hi), -3);
      expect_eq("worked example: first_err_ts", longint'(o.first_err_ts), stamp_of_pin(a + 10));
      expect_eq("worked example: excess_count", longint'(o.excess_count), 1);
      expect_eq("worked example: worst_debt", sgn(o.worst_debt), -1);
    end
    // The mirror with ticks only: bounds (-1, 3) after the first tick, OVERDUE at
    // the fifth tick after it and at every following one.
    gen.mon_reset(2);
    a = gen.last_pin + 1;
    gen.arm_apply(start_setting);
    gen.idle(1);
    gen.idle(32);
    settle();
    expect_bounds("mirror: first tick", a, -1, 3);
    for (int j = 1; j <= 4; j++)
      expect_bounds($sformatf("mirror: tick %0d after the first", j), a + 4 * j, -1 + j, 3);
    at = '{a + 20, a + 24, a + 28};
    expect_pulses("mirror: OVERDUE", RM_OVERDUE, a, a + 30, at);
    expect_bounds("mirror: lo at the limit, hi unknown", a + 20, 3, RM_HI_UNKNOWN);
  endtask
endclass

// A late attach with a wide range, then a device reset and an initialisation
// of many intervals: (0, 0), waiting and no error throughout, an apply during
// the wait keeps it; the first ACTIVATE: (1, 2) one cycle after it, then (2, 3),
// (3, 3) and OVERDUE at the fourth tick; the first REFRESH: (0, 1); a device
// reset before the first apply keeps that apply at (0, 0).
class tst_device_reset_exact extends dra_test;
  function new(string test_name, dra_vif_t test_vif, int unsigned test_seed);
    super.new(test_name, test_vif, test_seed);
    start_setting = dra_ctrl::setting(0, 4, 2, 2);
  endfunction

  // An initialisation: no REFRESH, no ACTIVATE, for a number of cycles.
  task init_cycles(int cycles);
    int kinds[4] = '{RM_K_NOP, RM_K_DESELECT, RM_K_MODE_WRITE, RM_K_PRECHARGE_ALL};
    repeat (cycles) gen.cmd(kinds[dra_ctrl::rnd(4)]);
  endtask

  task body();
    longint d0;
    longint s_pin;
    longint a;
    longint at[$];
    longint none[$];
    late_start(150);
    gen.apply(start_setting);
    gen.idle(5);
    d0 = gen.last_pin + 1;
    gen.dev_reset(4);
    // Ten intervals and more of initialisation, with an apply of the same setting.
    init_cycles(20);
    a = gen.last_pin + 1;
    gen.apply(start_setting);
    init_cycles(20 + int'(dra_ctrl::rnd(8)));
    s_pin = gen.last_pin + 1;
    gen.act(1);
    gen.pre(1);
    gen.idle(16);
    settle();
    begin
      dra_out_t o = after_pin(d0 - 1);
      expect_bits("wide before the device reset", 64'(o.debt_exact), 64'(0));
    end
    for (longint n = d0; n < s_pin; n++) begin
      dra_out_t o = after_pin(n);
      expect_bounds("waiting", n, 0, 0);
      expect_bits("debt_waiting while waiting", 64'(o.debt_waiting), 64'(1));
    end
    expect_pulses("no error while waiting", RM_OVERDUE, d0, s_pin, none);
    begin
      dra_out_t o = in_cycle(a + 1);
      expect_bits("an apply keeps the wait", 64'(o.debt_waiting), 64'(1));
    end
    begin
      dra_out_t o = after_pin(s_pin);
      expect_bits("debt_waiting after the ACTIVATE", 64'(o.debt_waiting), 64'(0));
    end
    expect_bounds("start of service by an ACTIVATE", s_pin, 0, 1);
    expect_bounds("first tick of the service", s_pin + 1, 1, 2);
    expect_bounds("second tick", s_pin + 5, 2, 3);
    expect_bounds("third tick: hi narrowed", s_pin + 9, 3, 3);
    expect_bounds("fourth tick: OVERDUE leaves (3, unknown)", s_pin + 13, 3, RM_HI_UNKNOWN);
    at = '{s_pin + 13, s_pin + 17};
    expect_pulses("OVERDUE at the fourth tick", RM_OVERDUE, d0, s_pin + 17, at);
    // The service started by a REFRESH.
    gen.dev_reset(2);
    init_cycles(9);
    s_pin = gen.last_pin + 1;
    gen.refresh();
    gen.idle(3);
    settle();
    expect_bounds("start of service by a REFRESH", s_pin, -1, 0);
    expect_bounds("first tick after a REFRESH start", s_pin + 1, 0, 1);
    // A device reset before the first apply: that apply keeps the debt at (0, 0).
    gen.mon_reset(2);
    gen.idle(2);
    gen.dev_reset(3);
    init_cycles(5);
    a = gen.last_pin + 1;
    gen.apply(start_setting);
    init_cycles(6);
    s_pin = gen.last_pin + 1;
    gen.act(2);
    gen.pre(2);
    gen.idle(2);
    settle();
    begin
      dra_out_t o = in_cycle(a + 1);
      expect_bits("first apply after a device reset: tracked", 64'(o.debt_valid), 64'(1));
      expect_bits("first apply after a device reset: waiting", 64'(o.debt_waiting), 64'(1));
      expect_eq("first apply after a device reset: lo", sgn(o.debt_lo), 0);
      expect_eq("first apply after a device reset: hi", sgn(o.debt_hi), 0);
      expect_bits("first apply after a device reset: exact", 64'(o.debt_exact), 64'(1));
    end
    expect_bounds("start after the first apply", s_pin, 0, 1);
    expect_bounds("first tick after the first apply", s_pin + 1, 1, 2);
    // Both limits 0: a start by a REFRESH and one by an ACTIVATE are exact, (0, 0).
    gen.dev_reset(2);
    gen.apply(dra_ctrl::setting(0, 4, 0, 0));
    init_cycles(3);
    s_pin = gen.last_pin + 1;
    gen.refresh();
    gen.idle(2);
    gen.dev_reset(2);
    init_cycles(3);
    a = gen.last_pin + 1;
    gen.act(3);
    gen.pre(3);
    settle();
    expect_bounds("limits 0: start by a REFRESH", s_pin, 0, 0);
    expect_bounds("limits 0: first tick after it", s_pin + 1, 1, 1);
    expect_bounds("limits 0: start by an ACTIVATE", a, 0, 0);
    expect_bounds("limits 0: first tick after it", a + 1, 1, 1);
    // A start of service in the cycle an apply ends: the apply rescales its range.
    gen.dev_reset(2);
    gen.apply(start_setting);
    init_cycles(3);
    s_pin = gen.last_pin + 1;
    gen.act(1);
    gen.arm_apply(start_setting);
    gen.pre(1);
    gen.idle(2);
    settle();
    expect_bounds("start in an apply cycle", s_pin, 0, 1);
    expect_bounds("first tick after a start in an apply cycle", s_pin + 1, 1, 2);
    need_sound = 1;
  endtask
endclass

// Mode changes by cfg_apply mid-run: 1x to 2x (doubled, widened, new timer
// and limits), 4x to 1x (floor and ceil), and a rescale that clamps.
class tst_mode_change extends dra_test;
  function new(string test_name, dra_vif_t test_vif, int unsigned test_seed);
    super.new(test_name, test_vif, test_seed);
  endfunction

  // Device reset, then `ticks` ticks without REFRESH; the apply is armed for the
  // pin cycle after the last tick and its pin cycle returned.
  task exact_then_apply(dra_setting_t from, dra_setting_t to, int ticks, output longint a,
                        output longint release_pin);
    int t = from.interval >> from.mode;
    exact_start(from);
    // A REFRESH starts the service; with pull-in limit 0 the debt is exact: (0, 0).
    gen.refresh();
    release_pin = gen.last_pin + 1;
    gen.idle((ticks - 1) * t + 1);
    a = gen.last_pin + 1;
    gen.arm_apply(to);
    gen.idle(1);
  endtask

  task body();
    longint a;
    longint r;
    longint at[$];
    // 1x to 2x: (3, 3) -> D in [2, 3] -> (4, 6), tick (5, 7), limits P' = 8.
    exact_then_apply(dra_ctrl::setting(0, 16, 4, 0), dra_ctrl::setting(1, 16, 4, 4), 3, a, r);
    gen.idle(45);
    settle();
    expect_bounds("1x: two ticks", a - 2, 2, 2);
    begin
      dra_out_t o = in_cycle(a + 1);
      expect_eq("1x to 2x: lo at the apply edge", sgn(o.debt_lo), 4);
      expect_eq("1x to 2x: hi at the apply edge", sgn(o.debt_hi), 6);
      // Worst debt 3 in 1x, kept and doubled.
      expect_eq("1x to 2x: worst debt kept, doubled", sgn(o.worst_debt), 6);
    end
    expect_bounds("2x: first tick", a, 5, 7);
    expect_bounds("2x: before the second tick", a + 7, 5, 7);
    expect_bounds("2x: second tick", a + 8, 6, 8);
    expect_bounds("2x: hi narrowed at lim_hi", a + 16, 7, 9);
    expect_bounds("2x: exact by narrowing", a + 32, 9, 9);
    at = '{a + 40};
    expect_pulses("2x: OVERDUE at lim_hi 9", RM_OVERDUE, a, a + 41, at);
    // 4x to 1x: (5, 5) -> D in [4, 5] -> (1, 2), tick (2, 3), T' = 16.
    exact_then_apply(dra_ctrl::setting(2, 16, 4, 0), dra_ctrl::setting(0, 16, 4, 4), 5, a, r);
    gen.idle(20);
    settle();
    expect_bounds("4x: four ticks", a - 2, 4, 4);
    begin
      dra_out_t o = in_cycle(a + 1);
      expect_eq("4x to 1x: lo at the apply edge", sgn(o.debt_lo), 1);
      expect_eq("4x to 1x: hi at the apply edge", sgn(o.debt_hi), 2);
      // Worst debt 5 in 4x reads 2 in 1x: rounded up.
      expect_eq("4x to 1x: worst debt rounded up", sgn(o.worst_debt), 2);
    end
    expect_bounds("1x: first tick", a, 2, 3);
    expect_bounds("1x: before the second tick", a + 15, 2, 3);
    expect_bounds("1x: second tick", a + 16, 3, 4);
    // A rescale that clamps: (9, 9) in 1x with P = 8 -> D in [8, 9] -> (16, 18) -> (16, 16).
    exact_then_apply(dra_ctrl::setting(0, 4, 8, 0), dra_ctrl::setting(1, 8, 8, 8), 9, a, r);
    gen.idle(6);
    settle();
    expect_bounds("1x: eight ticks", a - 2, 8, 8);
    begin
      dra_out_t o = in_cycle(a + 1);
      expect_eq("clamping rescale: lo", sgn(o.debt_lo), 16);
      expect_eq("clamping rescale: hi", sgn(o.debt_hi), 16);
    end
    expect_bounds("2x: first tick after the clamp", a, 17, 17);
    // 1x to 4x from an OVERDUE at limit 8: worst debt 10 reads 40, saturated to
    // 34; (9, unknown) after the report, D from 8 up -> from 32, the unknown
    // greatest debt the new limit -> (32, 32).
    exact_then_apply(dra_ctrl::setting(0, 4, 8, 0), dra_ctrl::setting(2, 16, 8, 8), 10, a, r);
    gen.idle(3);
    settle();
    begin
      dra_out_t o = in_cycle(a + 1);
      dra_out_t prior = after_pin(a - 2);
      expect_eq("1x: worst debt before the OVERDUE", sgn(prior.worst_debt), 9);
      expect_eq("1x to 4x: worst debt saturated", sgn(o.worst_debt), 34);
      expect_eq("1x to 4x: lo clamped", sgn(o.debt_lo), 32);
      expect_eq("1x to 4x: hi clamped", sgn(o.debt_hi), 32);
    end
    // An apply of the same setting widens an exact debt to two values: (2, 2)
    // after two ticks, applied off a tick: D in [1, 2].
    exact_start(dra_ctrl::setting(0, 8, 4, 0));
    gen.refresh();
    r = gen.last_pin + 1;
    gen.idle(10);
    a = gen.last_pin + 1;
    gen.arm_apply(dra_ctrl::setting(0, 8, 4, 0));
    gen.idle(3);
    settle();
    expect_bounds("exact before the same-setting apply", a - 2, 2, 2);
    begin
      dra_out_t o = in_cycle(a + 1);
      expect_eq("same setting: lo widened", sgn(o.debt_lo), 1);
      expect_eq("same setting: hi kept", sgn(o.debt_hi), 2);
    end
    expect_bounds("same setting: first tick on the new timer", a, 2, 3);
  endtask
endclass

// Each invalid setting: CONFIG at the apply, not tracked, bounds 0; then a
// valid apply restarts from the full range. CONFIG in the cycle of an
// OVERDUE; BANK_OPEN still judged under an invalid setting.
class tst_invalid_settings extends dra_test;
  function new(string test_name, dra_vif_t test_vif, int unsigned test_seed);
    super.new(test_name, test_vif, test_seed);
    start_setting = dra_ctrl::setting(0, 12, 3, 5);
  endfunction

  task one_bad(string what, dra_setting_t bad, int expected_count);
    longint a;
    a = gen.last_pin + 1;
    gen.apply(bad, 0);
    gen.idle(2);
    settle();
    begin
      dra_out_t o = in_cycle(a + 1);
      expect_bits({what, ": CONFIG pulse"}, 64'(o.err_pulse[RM_CONFIG]), 64'(1));
      expect_bits({what, ": cfg_bad"}, 64'(o.cfg_bad), 64'(1));
      expect_bits({what, ": cfg_applied"}, 64'(o.cfg_applied), 64'(1));
      expect_bits({what, ": not tracked"}, 64'(o.debt_valid), 64'(0));
      expect_eq({what, ": debt_lo"}, sgn(o.debt_lo), 0);
      expect_eq({what, ": debt_hi"}, sgn(o.debt_hi), 0);
      expect_bits({what, ": debt_exact"}, 64'(o.debt_exact), 64'(0));
      expect_eq({what, ": config_count"}, longint'(o.config_count), expected_count);
      o = in_cycle(a + 2);
      expect_bits({what, ": no CONFIG pulse in the next cycle"}, 64'(o.err_pulse[RM_CONFIG]),
                  64'(0));
    end
    // Valid again: the full range of the setting, then its first tick.
    a = gen.last_pin + 1;
    gen.apply(start_setting);
    gen.idle(2);
    settle();
    begin
      dra_out_t o = in_cycle(a + 1);
      expect_bits({what, ": valid apply: cfg_bad"}, 64'(o.cfg_bad), 64'(0));
      expect_eq({what, ": valid apply: full range lo"}, sgn(o.debt_lo), -5);
      expect_eq({what, ": valid apply: full range hi"}, sgn(o.debt_hi), 3);
      o = in_cycle(a + 2);
      expect_eq({what, ": valid apply: first tick lo"}, sgn(o.debt_lo), -4);
      expect_eq({what, ": valid apply: first tick hi"}, sgn(o.debt_hi), 4);
    end
  endtask

  task body();
    dra_setting_t bad;
    longint       tick_pin;
    late_start(100);
    gen.apply(start_setting);
    gen.idle(3);
    bad = start_setting;
    bad.mode = 3;
    one_bad("mode 3", bad, 1);
    bad = start_setting;
    bad.postpone = 9;
    one_bad("postponement limit 9", bad, 2);
    bad = start_setting;
    bad.pullin = 9;
    one_bad("pull-in limit 9", bad, 3);
    bad = start_setting;
    bad.interval = 0;
    one_bad("interval 0", bad, 4);
    bad = dra_ctrl::setting(2, 3, 1, 1);
    one_bad("interval 3 at 4x", bad, 5);
    bad = dra_ctrl::setting(1, 1, 1, 1);
    one_bad("interval 1 at 2x", bad, 6);
    // Intervals that do not divide by the factor: remainder 1 at 2x, 1 to 3 at 4x.
    bad = dra_ctrl::setting(1, 13, 1, 1);
    one_bad("odd interval at 2x", bad, 7);
    for (int rem = 1; rem < 4; rem++) begin
      bad = dra_ctrl::setting(2, 4 * (3 + int'(dra_ctrl::rnd(10))) + rem, 1, 1);
      one_bad($sformatf("interval remainder %0d at 4x", rem), bad, 7 + rem);
    end
    // CONFIG in the cycle of an OVERDUE: the apply edge judges the old setting.
    exact_start(dra_ctrl::setting(0, 3, 0, 0));
    // A REFRESH starts the service at (0, 0); ticks (1, 1), then OVERDUE.
    gen.refresh();
    gen.idle(3);
    tick_pin = gen.last_pin + 1;
    gen.idle(1);
    bad.mode = 3;
    gen.apply(bad, 0);
    settle();
    begin
      dra_out_t o = after_pin(tick_pin);
      expect_bits("CONFIG with OVERDUE", 64'(o.err_pulse), 64'(4'b1001));
    end
    // BANK_OPEN is judged under an invalid setting.
    gen.act(0);
    tick_pin = gen.last_pin + 1;
    gen.refresh();
    settle();
    begin
      dra_out_t o = after_pin(tick_pin);
      expect_bits("BANK_OPEN under an invalid setting", 64'(o.err_pulse[RM_BANK_OPEN]), 64'(1));
    end
  endtask
endclass

// clear_sticky in the cycle of a violation: the event of that cycle survives
// the clear, alone.
class tst_clear_in_violation extends dra_test;
  function new(string test_name, dra_vif_t test_vif, int unsigned test_seed);
    super.new(test_name, test_vif, test_seed);
    start_setting = dra_ctrl::setting(0, 4, 1, 1);
  endfunction

  task body();
    longint tick_pin;
    longint ref_pin;
    longint quiet;
    exact_start(start_setting);
    // An earlier error to be cleared: BANK_OPEN.
    tick_pin = gen.last_pin + 1;
    gen.act(2);
    gen.refresh();
    gen.pall();
    // The ACTIVATE starts the service (0, 1); ticks from the next cycle every 4
    // cycles: (0, 1) with the REFRESH, (1, 2), (2, 2), then lo_raw 3 > lim_hi 2
    // at the fourth tick: OVERDUE.
    tick_pin = tick_pin + 13;
    while (gen.last_pin + 1 < tick_pin) gen.idle(1);
    gen.idle(1);
    // The clear acts at the edge that ends the S1 cycle of the tick.
    gen.arm_clear();
    gen.idle(1);
    settle();
    begin
      dra_out_t prior = after_pin(tick_pin - 1);
      dra_out_t o = after_pin(tick_pin);
      expect_bits("BANK_OPEN sticky before the clear", 64'(prior.err_sticky[RM_BANK_OPEN]), 64'(1));
      expect_bits("OVERDUE in the clearing cycle", 64'(o.err_pulse[RM_OVERDUE]), 64'(1));
      expect_bits("only the clearing cycle's class sticky", 64'(o.err_sticky), 64'(4'b0001));
      expect_eq("overdue_count 1", longint'(o.overdue_count), 1);
      expect_eq("bank_open_count cleared", longint'(o.bank_open_count), 0);
      expect_eq("refresh_count cleared", longint'(o.refresh_count), 0);
      expect_bits("first error captured", 64'(o.first_err_valid), 64'(1));
      expect_eq("first error class", longint'(o.first_err_class), RM_OVERDUE);
      expect_eq("first error stamp", longint'(o.first_err_ts), stamp_of_pin(tick_pin));
      expect_eq("first error lo", sgn(o.first_err_lo), 3);
      expect_eq("worst debt from the clearing cycle", sgn(o.worst_debt), 3);
    end
    // A clear with a REFRESH in the cycle counts it.
    ref_pin = gen.last_pin + 1;
    gen.refresh();
    gen.arm_clear();
    gen.idle(1);
    settle();
    begin
      dra_out_t o = after_pin(ref_pin);
      expect_eq("refresh_count 1 after a clear with a REFRESH", longint'(o.refresh_count), 1);
      expect_bits("sticky cleared", 64'(o.err_sticky), 64'(0));
      expect_bits("first error cleared", 64'(o.first_err_valid), 64'(0));
      expect_eq("first error fields 0", longint'(o.first_err_ts), 0);
    end
    // A clear with nothing in the cycle: off the ticks of a fresh release.
    gen.dev_reset(2);
    gen.idle(2);
    gen.arm_clear();
    quiet = gen.last_pin + 1;
    gen.idle(1);
    settle();
    begin
      dra_out_t o = in_cycle(quiet + 1);
      expect_eq("refresh_count 0 after a quiet clear", longint'(o.refresh_count), 0);
      expect_bits("sticky 0 after a quiet clear", 64'(o.err_sticky), 64'(0));
      expect_eq("worst debt: lo_raw of the clearing cycle (waiting)", sgn(o.worst_debt), 0);
      expect_bits("counters 0", 64'({
                  o.overdue_count, o.excess_count, o.bank_open_count, o.config_count}), 64'(0));
    end
  endtask
endclass

// Random legal controller behaviour (any phase, any debt in range), with device
// and block resets, late attach, mode changes, invalid applies and clears:
// OVERDUE, EXCESS and BANK_OPEN are never raised.
class tst_legal_random extends dra_test;
  int cycles;

  function new(string test_name, dra_vif_t test_vif, int unsigned test_seed);
    super.new(test_name, test_vif, test_seed);
    cycles = 60000;
    legal_only = 1;
    need_sound = 1;
  endfunction

  function void configure();
    int mode = int'(dra_ctrl::rnd(3));
    int interval = (1 + int'(dra_ctrl::rnd(30))) << mode;
    start_setting =
        dra_ctrl::setting(mode, interval, int'(dra_ctrl::rnd(9)), int'(dra_ctrl::rnd(9)));
  endfunction

  virtual function void knobs();
    gen.knobs.ppm_dev_reset = 150;
    gen.knobs.ppm_mon_reset = 150;
    gen.knobs.ppm_mode_change = 400;
    gen.knobs.ppm_same_apply = 200;
    gen.knobs.ppm_bad_apply = 100;
    gen.knobs.ppm_clear = 1000;
    gen.knobs.ppm_cfg_noise = 3000;
    gen.knobs.change_limits = 1;
  endfunction

  // The controller goes on with its traffic until the end.
  task finale();
    gen.run_random(4);
  endtask

  task body();
    knobs();
    late_start(int'(dra_ctrl::rnd(400)));
    // The apply rides on the controller's next command.
    gen.arm_apply(start_setting);
    gen.run_random(cycles);
  endtask
endclass

// Random traffic with injected overdue, excess and open-bank faults: every
// error matches the model, and each class is raised.
class tst_injected_random extends tst_legal_random;
  function new(string test_name, dra_vif_t test_vif, int unsigned test_seed);
    super.new(test_name, test_vif, test_seed);
    legal_only = 0;
    need_class = '{1, 1, 1, 1};
  endfunction

  function void knobs();
    super.knobs();
    gen.knobs.ppm_skip = 600;
    gen.knobs.ppm_pull = 600;
    gen.knobs.ppm_open_ref = 600;
    gen.knobs.ppm_bad_apply = 300;
    gen.knobs.ppm_dev_reset = 300;
  endfunction
endclass

// Block reset in operation: with an apply and a clear at the same edge (the
// reset wins), then random traffic with frequent block and device resets.
class tst_reset_in_operation extends tst_injected_random;
  function new(string test_name, dra_vif_t test_vif, int unsigned test_seed);
    super.new(test_name, test_vif, test_seed);
    cycles = 30000;
    need_class = '{0, 0, 0, 0};
  endfunction

  function void knobs();
    super.knobs();
    gen.knobs.ppm_mon_reset = 2000;
    gen.knobs.ppm_dev_reset = 1000;
  endfunction

  task body();
    longint r;
    knobs();
    late_start(100);
    gen.apply(start_setting);
    gen.run_random(500);
    r = gen.last_pin + 1;
    gen.arm_apply(start_setting);
    gen.arm_clear();
    gen.mon_reset(1);
    gen.idle(3);
    settle();
    begin
      dra_out_t o = in_cycle(r + 1);
      expect_bits("reset wins over apply", 64'(o.cfg_applied), 64'(0));
      expect_bits("bank view UNKNOWN after the reset", 64'(o.bank_unknown), 64'({TB_BANKS{1'b1}}));
      expect_eq("worst debt NONE after the reset", sgn(o.worst_debt), RM_DEBT_NONE);
    end
    gen.apply(start_setting);
    gen.run_random(cycles);
  endtask
endclass

// One command judged per clock and the pins-to-pulse latency, measured: a
// REFRESH on every cycle at an exact debt with both limits 0 raises EXCESS at
// every one; an ACTIVATE shows in the view, an apply in cfg_applied.
class tst_rate_latency extends dra_test;
  function new(string test_name, dra_vif_t test_vif, int unsigned test_seed);
    super.new(test_name, test_vif, test_seed);
    start_setting = dra_ctrl::setting(0, 5000, 0, 0);
  endfunction

  task body();
    longint first;
    longint n_refs;
    longint pulses;
    longint judged_refs;
    longint first_pulse;
    int     latency;
    int     act_latency;
    int     apply_latency;
    longint a;
    real    rate;
    n_refs = 1000;
    a = gen.last_pin + 1;
    gen.drive(RM_K_DESELECT, 0, 1, 1);
    gen.arm_apply(start_setting);
    a = gen.last_pin + 1;
    gen.dev_reset(2);
    // A REFRESH starts the service at (0, 0); the next cancels the first tick;
    // every REFRESH after it is EXCESS.
    gen.refresh();
    gen.refresh();
    first = gen.last_pin + 1;
    repeat (int'(n_refs)) gen.refresh();
    gen.act(1);
    settle(8);
    // Apply latency: cfg_applied rises in the cycle after the apply.
    apply_latency = -1;
    for (longint e = a; e <= a + 4; e++)
      if (apply_latency < 0 && in_cycle(e).cfg_applied === 1'b1) apply_latency = int'(e - a);
    pulses = 0;
    first_pulse = -1;
    judged_refs = 0;
    for (longint e = first; e <= first + n_refs + 4; e++) begin
      dra_out_t o = in_cycle(e);
      dra_out_t p = in_cycle(e - 1);
      if (o.err_pulse[RM_EXCESS] === 1'b1) begin
        pulses++;
        if (first_pulse < 0) first_pulse = e;
      end
      if (e >= first + 2 && o.refresh_count !== p.refresh_count) judged_refs++;
    end
    latency = first_pulse < 0 ? -1 : int'(first_pulse - first);
    act_latency = -1;
    for (longint e = first + n_refs; e <= first + n_refs + 4; e++) begin
      dra_out_t o = in_cycle(e);
      if (act_latency < 0 && o.bank_open[1] === 1'b1) act_latency = int'(e - (first + n_refs));
    end
    rate = real'(pulses) / real'(n_refs);
    $display(
        "commands judged per clock = %0.3f (%0d EXCESS pulses for %0d back-to-back REFRESH, target 1)",
        rate, pulses, n_refs);
    $display("refresh_count changed in %0d cycles of %0d REFRESH (saturation at %0d)", judged_refs,
             n_refs, RM_CNT_MAX);
    $display("latency pins to err_pulse = %0d cycles (specification: 2)", latency);
    $display("latency pins to bank_open = %0d cycles (specification: 2)", act_latency);
    $display("latency cfg_apply to cfg_applied = %0d cycles (specification: 1)", apply_latency);
    expect_eq("EXCESS pulses, one per REFRESH", pulses, n_refs);
    expect_eq("refresh_count steps", judged_refs,
              n_refs < RM_CNT_MAX - 2 ? n_refs : RM_CNT_MAX - 2);  // two counted before
    expect_eq("latency pins to pulse", latency, 2);
    expect_eq("latency pins to bank view", act_latency, 2);
    expect_eq("latency apply to cfg_applied", apply_latency, 1);
    own_checks++;
    if (rate < 1.0) begin
      own_fails++;
      $display("CHECK FAILED commands judged per clock %0.3f below the target of 1", rate);
    end
  endtask
endclass

// Every counter saturates and the time stamp wraps (reachable in a short run
// at the small set; at the default set the REFRESH and EXCESS counters).
class tst_saturation extends dra_test;
  function new(string test_name, dra_vif_t test_vif, int unsigned test_seed);
    super.new(test_name, test_vif, test_seed);
    start_setting   = dra_ctrl::setting(0, 1, 0, 0);
    watchdog_cycles = 1000000;
  endfunction

  task body();
    // Beyond saturation, with a few ticks of the longer interval cancelling a REFRESH each.
    longint n = RM_CNT_MAX + 20;
    bit     small_set = TB_CNT_W <= 8;
    exact_start(start_setting);
    gen.refresh();
    // T = 1 and both limits 0: every cycle without a REFRESH is OVERDUE.
    if (small_set) gen.idle(int'(n));
    // With a longer interval every REFRESH after the start of service is
    // EXCESS; a tick cancels one now and then.
    gen.apply(dra_ctrl::setting(0, 10000, 0, 0));
    gen.dev_reset(2);
    gen.idle(1);
    repeat (int'(n)) gen.refresh();
    if (small_set) begin
      repeat (int'(n)) begin
        gen.act(0);
        gen.refresh();
      end
      repeat (int'(n)) gen.apply(dra_ctrl::setting(3, 1, 0, 0), 0);
    end
    settle();
    begin
      dra_out_t o = in_cycle(gen.k - 1);
      expect_eq("refresh_count saturated", longint'(o.refresh_count), RM_CNT_MAX);
      expect_eq("excess_count saturated", longint'(o.excess_count), RM_CNT_MAX);
      if (small_set) begin
        expect_eq("overdue_count saturated", longint'(o.overdue_count), RM_CNT_MAX);
        expect_eq("bank_open_count saturated", longint'(o.bank_open_count), RM_CNT_MAX);
        expect_eq("config_count saturated", longint'(o.config_count), RM_CNT_MAX);
      end
    end
  endtask
endclass

// Rescales at an apply that land beyond the new limits: a greatest debt below
// the new pull-in limit and a least debt above the new postponement limit are
// clamped to them ("Rescale at an apply"); a worst debt rescaled below the
// range of a debt value saturates at -33 ("Worst debt").
class tst_rescale_corners extends dra_test;
  function new(string test_name, dra_vif_t test_vif, int unsigned test_seed);
    super.new(test_name, test_vif, test_seed);
  endfunction

  // The service started by a REFRESH, then `count` REFRESHes, none on a tick
  // but the first (T is long); returns the pin cycle of the start.
  task pull_in(dra_setting_t s, int count, output longint start_pin);
    exact_start(s);
    start_pin = gen.last_pin + 1;
    repeat (count + 1) gen.refresh();
  endtask

  task body();
    longint s_pin;
    longint a;
    // Greatest debt below the new pull-in limit. 1x, T = 64, P = 0, I = 8:
    // the REFRESH start leaves (-1, 0), the REFRESH on the first tick keeps it,
    // eight more reach (-8, -8). The apply of limits 2/2 after a NOP takes
    // D in [-9, -8] to (-2, -2), clamped at both ends; its tick (-1, -1).
    pull_in(dra_ctrl::setting(0, 64, 0, 8), 9, s_pin);
    gen.idle(1);
    a = gen.last_pin + 1;
    gen.arm_apply(dra_ctrl::setting(0, 64, 2, 2));
    gen.idle(1);
    gen.idle(2);
    settle();
    expect_bounds("pull-in: started by a REFRESH", s_pin, -1, 0);
    expect_bounds("pull-in: at the limit -8", a - 2, -8, -8);
    begin
      dra_out_t o = in_cycle(a + 1);
      expect_eq("hi below the new pull-in limit: lo", sgn(o.debt_lo), -2);
      expect_eq("hi below the new pull-in limit: hi", sgn(o.debt_hi), -2);
      expect_bits("hi below the new pull-in limit: exact", 64'(o.debt_exact), 64'(1));
    end
    expect_bounds("pull-in: first tick on the new timer", a, -1, -1);
    // Least debt above the new postponement limit. 1x, T = 4, P = 8, I = 0:
    // the REFRESH start leaves (0, 0), eight ticks (8, 8), the ninth in the S1
    // cycle of the apply edge (9, 9): D in [8, 9], clamped to (2, 2) by the
    // limits 2/2; its tick (3, 3), the next OVERDUE.
    exact_start(dra_ctrl::setting(0, 4, 8, 0));
    s_pin = gen.last_pin + 1;
    gen.refresh();
    gen.idle(8 * 4 + 1);
    a = gen.last_pin + 1;
    gen.arm_apply(dra_ctrl::setting(0, 4, 2, 2));
    gen.idle(1);
    gen.idle(5);
    settle();
    expect_bounds("postponed: started by a REFRESH", s_pin, 0, 0);
    expect_bounds("postponed: eight ticks", a - 2, 8, 8);
    begin
      dra_out_t o = in_cycle(a + 1);
      expect_eq("lo above the new postponement limit: lo", sgn(o.debt_lo), 2);
      expect_eq("lo above the new postponement limit: hi", sgn(o.debt_hi), 2);
    end
    expect_bounds("postponed: first tick on the new timer", a, 3, 3);
    begin
      longint at[$] = '{a + 4};
      expect_pulses("postponed: OVERDUE at the second tick", RM_OVERDUE, a - 2, a + 5, at);
    end
    // Worst debt saturated at the bottom. 2x, T = 100, P = 0, I = 16: the
    // start, the REFRESH on the first tick and sixteen more leave (-16, -16);
    // the next REFRESH is EXCESS with lo_raw -17. A clear and an apply to 4x
    // (I' = 32) at the edge that ends its S1 cycle: the worst debt is that
    // lo_raw, -17, doubled to -34 and saturated to -33; the bounds after the
    // report (unknown, -16): the unknown least debt becomes the new limit -32
    // and -16 doubled is -32.
    pull_in(dra_ctrl::setting(1, 200, 0, 8), 17, s_pin);
    a = gen.last_pin + 1;
    gen.refresh();
    gen.arm_clear();
    gen.arm_apply(dra_ctrl::setting(2, 200, 0, 8));
    gen.idle(1);
    gen.idle(2);
    settle();
    expect_bounds("2x: at the limit -16", a - 1, -16, -16);
    begin
      dra_out_t o = in_cycle(a + 2);
      expect_bits("2x: EXCESS one beyond", 64'(o.err_pulse), 64'(4'b0010));
      expect_eq("worst debt -17 in 2x to 4x: saturated", sgn(o.worst_debt), -33);
      expect_eq("2x to 4x: lo clamped", sgn(o.debt_lo), -32);
      expect_eq("2x to 4x: hi", sgn(o.debt_hi), -32);
      expect_bits("clear with the EXCESS: sticky", 64'(o.err_sticky), 64'(4'b0010));
      expect_eq("clear with the EXCESS: excess_count", longint'(o.excess_count), 1);
      expect_eq("clear with the EXCESS: first_err_class", longint'(o.first_err_class), RM_EXCESS);
      expect_eq("clear with the EXCESS: first_err_lo", sgn(o.first_err_lo), -17);
      expect_eq("clear with the EXCESS: first_err_hi", sgn(o.first_err_hi), -17);
      expect_eq("clear with the EXCESS: first_err_ts", longint'(o.first_err_ts), stamp_of_pin(a));
    end
  endtask
endclass

// The start of service while the debt is not tracked: a device reset before
// any apply, then an ACTIVATE (or a REFRESH) ends the wait ("Start of
// service": waiting follows the device whether or not the debt is tracked),
// so the first valid apply after it takes the full range, not (0, 0).
class tst_service_before_apply extends dra_test;
  function new(string test_name, dra_vif_t test_vif, int unsigned test_seed);
    super.new(test_name, test_vif, test_seed);
    start_setting = dra_ctrl::setting(0, 12, 3, 5);
  endfunction

  task one_start(string what, int kind);
    longint s_pin;
    longint a;
    gen.mon_reset(2);
    gen.dev_reset(2);
    gen.idle(3);
    s_pin = gen.last_pin + 1;
    if (kind == RM_K_ACTIVATE) begin
      gen.act(1);
      gen.pre(1);
    end else begin
      gen.refresh();
      gen.idle(1);
    end
    gen.idle(2);
    a = gen.last_pin + 1;
    gen.apply(start_setting);
    gen.idle(2);
    settle();
    begin
      dra_out_t o = after_pin(s_pin - 1);
      expect_bits({what, ": waiting before the start"}, 64'(o.debt_waiting), 64'(1));
      expect_bits({what, ": not tracked before the start"}, 64'(o.debt_valid), 64'(0));
      o = after_pin(s_pin);
      expect_bits({what, ": the wait ends while not tracked"}, 64'(o.debt_waiting), 64'(0));
      o = in_cycle(a + 1);
      expect_bits({what, ": first apply: tracked"}, 64'(o.debt_valid), 64'(1));
      expect_bits({what, ": first apply: not waiting"}, 64'(o.debt_waiting), 64'(0));
      expect_eq({what, ": first apply: full range lo"}, sgn(o.debt_lo), -5);
      expect_eq({what, ": first apply: full range hi"}, sgn(o.debt_hi), 3);
    end
    expect_bounds({what, ": first tick after the apply"}, a, -4, 4);
  endtask

  task body();
    one_start("ACTIVATE", RM_K_ACTIVATE);
    one_start("REFRESH", RM_K_REFRESH);
  endtask
endclass

// Recovery after a report ("After a report"): at 1x, interval 4, both limits
// 2, after a device reset (a) a controller that lets its debt run is reported
// OVERDUE at the fourth tick and at every tick after it without a REFRESH,
// and paying it all back with back-to-back REFRESHes is no EXCESS; (b) one
// that pulls in past the pull-in limit is reported EXCESS, and letting that
// credit run out is no OVERDUE. In both the other bound stays unknown until an
// apply of the same setting makes it the limit again. The auditor's ticks come
// from the timer rules: the start-of-service cycle restarts the timer, so the
// next S1 cycle ticks and every T-th after it until the apply restarts it.
class tst_recovery_other_class extends dra_test;
  localparam int T = 4;
  localparam int P = 2;
  localparam int I = 2;
  localparam int LIM_HI = P + 1;
  localparam int LIM_LO = -I;

  longint refs[$];  // pin cycles of the REFRESHes of the case

  function new(string test_name, dra_vif_t test_vif, int unsigned test_seed);
    super.new(test_name, test_vif, test_seed);
    start_setting = dra_ctrl::setting(0, T, P, I);
    need_sound = 1;
  endfunction

  // Block reset, the apply, one device reset cycle, three NOPs, then the start
  // of service by ACTIVATE bank 0 and its PRECHARGE. The controller owes
  // nothing at the ACTIVATE and falls due `due_after` pin cycles later: its
  // timer started less than one interval before ("Start of service").
  // Returns the pin cycle of the ACTIVATE.
  task start_service(int due_after, output longint s_pin, output longint case_pin);
    refs.delete();
    case_pin = gen.last_pin + 1;
    gen.mon_reset(2);
    gen.apply(start_setting);
    gen.dev_reset(1);
    gen.idle(3);
    gen.service_due_after = due_after;
    s_pin = gen.last_pin + 1;
    gen.act(0);
    gen.pre(0);
  endtask

  task do_refresh();
    refs.push_back(gen.last_pin + 1);
    gen.refresh();
  endtask

  function bit is_ref(longint pin);
    foreach (refs[i]) if (refs[i] == pin) return 1;
    return 0;
  endfunction

  // A tick of the auditor's timer in the S1 cycle of this pin cycle.
  static function bit is_tick(longint pin, longint first_tick);
    return pin >= first_tick && (pin - first_tick) % T == 0;
  endfunction

  // The controller pays each refresh in the pin cycle it falls due.
  task pay_when_due(int intervals);
    repeat (intervals * T) begin
      if (gen.due_now()) do_refresh();
      else gen.idle(1);
    end
  endtask

  // An apply of the same setting off a due cycle, the unknown bound anchored
  // by it; returns its pin cycle.
  task reapply(bit lo_unknown, output longint a);
    if (gen.due_now()) do_refresh();
    gen.apply_anchors_lo = lo_unknown;
    gen.apply_anchors_hi = !lo_unknown;
    a = gen.last_pin + 1;
    gen.apply(start_setting);
  endtask

  function void expect_unknown_lo(string what, longint pin, bit unknown);
    dra_out_t o = after_pin(pin);
    own_checks++;
    if ((sgn(o.debt_lo) == RM_LO_UNKNOWN) != unknown) begin
      own_fails++;
      $display("[%0d] CHECK FAILED %s: debt_lo after pin cycle %0d is %0d, unknown expected %0b",
               gen.k, what, pin, sgn(o.debt_lo), unknown);
    end
  endfunction

  function void expect_unknown_hi(string what, longint pin, bit unknown);
    dra_out_t o = after_pin(pin);
    own_checks++;
    if ((sgn(o.debt_hi) == RM_HI_UNKNOWN) != unknown) begin
      own_fails++;
      $display("[%0d] CHECK FAILED %s: debt_hi after pin cycle %0d is %0d, unknown expected %0b",
               gen.k, what, pin, sgn(o.debt_hi), unknown);
    end
  endfunction

  // (a) OVERDUE, then the debt paid back: no EXCESS.
  task case_overdue_then_paid();
    longint s_pin;
    longint case_pin;
    longint first_tick;
    longint run_start;
    longint clear_pin;
    longint a;
    longint overdue_at[$];
    longint none[$];
    longint dues;
    int run_length;
    int expected_length;
    int lo;
    int lo_after[longint];
    // The controller's timer ticks in the cycles of the auditor's.
    start_service(1, s_pin, case_pin);
    first_tick = s_pin + 1;
    // No REFRESH for eight intervals; the ninth tick starts the run of REFRESHes.
    run_start  = first_tick + 8 * T;
    // A clear two cycles after the fourth tick, off a tick: the next OVERDUE is
    // captured with hi unknown.
    clear_pin  = first_tick + 3 * T + 2;
    while (gen.last_pin + 1 < run_start) begin
      if (gen.last_pin + 1 == clear_pin) gen.arm_clear();
      gen.idle(1);
    end
    expect_eq("(a) controller's debt before the run", gen.debt, 8);
    run_length = 0;
    do begin
      do_refresh();
      run_length++;
      own_checks++;
      if (gen.debt < 0) begin
        own_fails++;
        $display("[%0d] CHECK FAILED (a) controller's debt %0d below 0 in the run", gen.k,
                 gen.debt);
      end
    end while (gen.debt > 0);
    // What fell due: a refresh at each tick up to the end of the run.
    expected_length = 0;
    do begin
      expected_length++;
      dues = 0;
      for (longint n = first_tick; n < run_start + expected_length; n++)
      if (is_tick(n, first_tick)) dues++;
    end while (dues != expected_length);
    expect_eq("(a) REFRESHes in the run", run_length, expected_length);
    pay_when_due(4);
    reapply(0, a);
    pay_when_due(3);
    settle();
    // Steps 2 to 5 for lo from the first tick, (1, 2), to the apply: it moves
    // with the tick and the REFRESH, narrows at lim_lo, and an OVERDUE sets it
    // to lim_hi; no EXCESS can touch it while hi is unknown.
    lo = 1;
    for (longint n = first_tick + 1; n < a; n++) begin
      int lo_raw = lo + int'(is_tick(n, first_tick)) - int'(is_ref(n));
      if (lo_raw > LIM_HI) begin
        overdue_at.push_back(n);
        lo = LIM_HI;
      end else lo = lo_raw < LIM_LO ? LIM_LO : lo_raw;
      lo_after[n] = lo;
    end
    expect_eq("(a) OVERDUE at ticks 4 to 8", overdue_at.size(), 5);
    if (overdue_at.size() == 5) begin
      expect_eq("(a) first OVERDUE at the fourth tick", overdue_at[0], first_tick + 3 * T);
      expect_eq("(a) last OVERDUE at the eighth tick", overdue_at[4], first_tick + 7 * T);
    end
    expect_pulses("(a) OVERDUE at every tick without a REFRESH from the fourth", RM_OVERDUE,
                  case_pin, done_pin(), overdue_at);
    expect_pulses("(a) no EXCESS at any time", RM_EXCESS, case_pin, done_pin(), none);
    expect_bounds("(a) start of service by the ACTIVATE", s_pin, 0, 1);
    expect_bounds("(a) first tick", first_tick, 1, 2);
    expect_bounds("(a) second tick", first_tick + T, 2, 3);
    expect_bounds("(a) third tick: hi narrowed", first_tick + 2 * T, 3, 3);
    // The outputs after pin cycle a - 1 show the apply edge.
    for (longint n = first_tick + 1; n < a - 1; n++) begin
      dra_out_t o = after_pin(n);
      expect_eq($sformatf("(a) debt_lo after pin cycle %0d", n), sgn(o.debt_lo), lo_after[n]);
      expect_unknown_hi("(a) hi unknown from the first OVERDUE to the apply", n,
                        n >= first_tick + 3 * T);
    end
    expect_eq("(a) lo at the pull-in limit after the run", lo_after[run_start+run_length-1],
              LIM_LO);
    begin
      dra_out_t o = after_pin(first_tick + 3 * T);
      expect_eq("(a) first error: OVERDUE", longint'(o.first_err_class), RM_OVERDUE);
      expect_eq("(a) first error: lo_raw", sgn(o.first_err_lo), LIM_HI + 1);
      expect_eq("(a) first error: hi_raw, hi still known", sgn(o.first_err_hi), LIM_HI + 1);
      expect_eq("(a) worst debt of a reported OVERDUE", sgn(o.worst_debt), LIM_HI + 1);
      o = after_pin(clear_pin - 1);
      expect_bits("(a) cleared: first error", 64'(o.first_err_valid), 64'(0));
      expect_eq("(a) cleared: worst debt is lo_raw of the clearing cycle", sgn(o.worst_debt),
                LIM_HI);
      o = after_pin(first_tick + 4 * T);
      expect_bits("(a) captured after the clear", 64'(o.first_err_valid), 64'(1));
      expect_eq("(a) captured after the clear: OVERDUE", longint'(o.first_err_class), RM_OVERDUE);
      expect_eq("(a) captured after the clear: lo_raw", sgn(o.first_err_lo), LIM_HI + 1);
      expect_eq("(a) captured after the clear: hi_raw is the marker", sgn(o.first_err_hi),
                RM_HI_UNKNOWN);
      expect_eq("(a) captured after the clear: stamp", longint'(o.first_err_ts), stamp_of_pin(
                first_tick + 4 * T));
      expect_eq("(a) worst debt after the clear", sgn(o.worst_debt), LIM_HI + 1);
      o = after_pin(done_pin());
      expect_bits("(a) no EXCESS sticky", 64'(o.err_sticky[RM_EXCESS]), 64'(0));
      expect_eq("(a) excess_count", longint'(o.excess_count), 0);
    end
    // The apply: c = (lo - 1, unknown), lo clamped to -I, the unknown hi the
    // new limit P; the next S1 cycle ticks on the restarted timer.
    begin
      dra_out_t o = in_cycle(a + 1);
      int lo_apply = lo_after[a-1] - 1 < -I ? -I : lo_after[a-1] - 1;
      expect_eq("(a) apply: lo", sgn(o.debt_lo), lo_apply);
      expect_eq("(a) apply: hi known again, the limit", sgn(o.debt_hi), P);
      expect_bits("(a) apply: tracked", 64'(o.debt_valid), 64'(1));
      expect_bounds("(a) first tick after the apply", a, lo_apply + 1, P + 1);
    end
    for (longint n = a - 1; n <= done_pin(); n++) begin
      expect_unknown_lo("(a) both bounds known after the apply", n, 0);
      expect_unknown_hi("(a) both bounds known after the apply", n, 0);
    end
  endtask

  // (b) EXCESS, then the credit run out: no OVERDUE.
  task case_excess_then_run_out();
    longint s_pin;
    longint case_pin;
    longint first_tick;
    longint run_end;
    longint clear_pin;
    longint a;
    longint excess_at[$];
    longint none[$];
    longint dues;
    int lo;
    int hi;
    int hi_after[longint];
    int first_lo_raw;
    int first_hi_raw;
    // The controller falls due one cycle after each of the auditor's ticks:
    // twelve REFRESHes from the cycle after the PRECHARGE pass three of its
    // dues, and its debt falls to -9.
    start_service(2, s_pin, case_pin);
    first_tick = s_pin + 1;
    repeat (12) do_refresh();
    run_end = gen.last_pin;
    dues = 0;
    for (longint n = s_pin + 2; n <= run_end; n++) if ((n - (s_pin + 2)) % T == 0) dues++;
    expect_eq("(b) controller's debt after the run", gen.debt, dues - 12);
    expect_eq("(b) controller's debt after the run: -9", gen.debt, -9);
    // No REFRESH until its debt is back at 0, with a clear on the way (lo unknown).
    clear_pin = run_end + 3;
    while (gen.debt < 0) begin
      if (gen.last_pin + 1 == clear_pin) gen.arm_clear();
      gen.idle(1);
    end
    pay_when_due(3);
    reapply(1, a);
    pay_when_due(3);
    settle();
    // Steps 2 to 5 for hi from the first tick, (1, 2), to the apply: it moves
    // with the tick and the REFRESH, narrows at lim_hi, and an EXCESS sets it
    // to lim_lo; no OVERDUE can touch it while lo is unknown. lo follows its
    // own rule up to the first EXCESS, for the capture.
    lo = 1;
    hi = 2;
    first_lo_raw = 0;
    first_hi_raw = 0;
    for (longint n = first_tick + 1; n < a; n++) begin
      int delta = int'(is_tick(n, first_tick)) - int'(is_ref(n));
      int hi_raw = hi + delta;
      int lo_raw = lo + delta;
      if (is_ref(n) && hi_raw < LIM_LO) begin
        if (excess_at.size() == 0) begin
          first_lo_raw = lo_raw;
          first_hi_raw = hi_raw;
        end
        excess_at.push_back(n);
        hi = LIM_LO;
      end else hi = hi_raw > LIM_HI ? LIM_HI : hi_raw;
      if (excess_at.size() == 0) lo = lo_raw < LIM_LO ? LIM_LO : lo_raw;
      hi_after[n] = hi;
    end
    own_checks++;
    if (excess_at.size() == 0 || excess_at[0] < s_pin + 2 || excess_at[$] > run_end) begin
      own_fails++;
      $display("[%0d] CHECK FAILED (b) EXCESS expected only during the run %0d..%0d: %0d of them",
               gen.k, s_pin + 2, run_end, excess_at.size());
    end
    expect_pulses("(b) EXCESS during the run of REFRESHes", RM_EXCESS, case_pin, done_pin(),
                  excess_at);
    expect_pulses("(b) no OVERDUE at any time", RM_OVERDUE, case_pin, done_pin(), none);
    expect_bounds("(b) start of service by the ACTIVATE", s_pin, 0, 1);
    expect_bounds("(b) first tick", first_tick, 1, 2);
    // The outputs after pin cycle a - 1 show the apply edge.
    for (longint n = first_tick + 1; n < a - 1; n++) begin
      dra_out_t o = after_pin(n);
      expect_eq($sformatf("(b) debt_hi after pin cycle %0d", n), sgn(o.debt_hi), hi_after[n]);
      if (excess_at.size() != 0)
        expect_unknown_lo("(b) lo unknown from the first EXCESS to the apply", n,
                          n >= excess_at[0]);
    end
    if (excess_at.size() != 0) begin
      dra_out_t o = after_pin(excess_at[0]);
      expect_eq("(b) first error: EXCESS", longint'(o.first_err_class), RM_EXCESS);
      expect_eq("(b) first error: lo_raw", sgn(o.first_err_lo), first_lo_raw);
      expect_eq("(b) first error: hi_raw", sgn(o.first_err_hi), first_hi_raw);
      expect_eq("(b) first error: stamp", longint'(o.first_err_ts), stamp_of_pin(excess_at[0]));
    end
    // A clear with lo unknown: the worst debt is NONE, and stays so while lo
    // is unknown; nothing is raised after it.
    for (longint n = clear_pin - 1; n < a; n++) begin
      dra_out_t o = after_pin(n);
      expect_eq($sformatf("(b) worst debt NONE after pin cycle %0d", n), sgn(o.worst_debt),
                RM_DEBT_NONE);
    end
    begin
      dra_out_t o = after_pin(done_pin());
      expect_bits("(b) nothing raised after the clear", 64'(o.err_sticky), 64'(0));
      expect_bits("(b) nothing captured after the clear", 64'(o.first_err_valid), 64'(0));
    end
    // The apply: c = (unknown, hi), the unknown lo the new limit -I, hi
    // clamped to P; the next S1 cycle ticks on the restarted timer.
    begin
      dra_out_t o = in_cycle(a + 1);
      int hi_apply = hi_after[a-1] > P ? P : hi_after[a-1] < -I ? -I : hi_after[a-1];
      expect_eq("(b) apply: lo known again, the limit", sgn(o.debt_lo), -I);
      expect_eq("(b) apply: hi", sgn(o.debt_hi), hi_apply);
      expect_bounds("(b) first tick after the apply", a, -I + 1, hi_apply + 1);
      o = after_pin(a);
      expect_eq("(b) worst debt from the first cycle with lo known", sgn(o.worst_debt), -I + 1);
    end
    for (longint n = a - 1; n <= done_pin(); n++) begin
      expect_unknown_lo("(b) both bounds known after the apply", n, 0);
      expect_unknown_hi("(b) both bounds known after the apply", n, 0);
    end
  endtask

  task body();
    case_overdue_then_paid();
    case_excess_then_run_out();
  endtask
endclass

function automatic dra_test dra_make_test(string name, dra_vif_t vif, int unsigned seed);
  case (name)
    "postpone_limit": begin
      tst_postpone_limit t = new(name, vif, seed);
      return t;
    end
    "pullin_limit": begin
      tst_pullin_limit t = new(name, vif, seed);
      return t;
    end
    "fgr_modes": begin
      tst_fgr_modes t = new(name, vif, seed);
      return t;
    end
    "refresh_bank_open": begin
      tst_refresh_bank_open t = new(name, vif, seed);
      return t;
    end
    "refresh_banks_unknown": begin
      tst_refresh_banks_unknown t = new(name, vif, seed);
      return t;
    end
    "late_attach_narrowing": begin
      tst_late_attach_narrowing t = new(name, vif, seed);
      return t;
    end
    "device_reset_exact": begin
      tst_device_reset_exact t = new(name, vif, seed);
      return t;
    end
    "mode_change": begin
      tst_mode_change t = new(name, vif, seed);
      return t;
    end
    "invalid_settings": begin
      tst_invalid_settings t = new(name, vif, seed);
      return t;
    end
    "clear_in_violation": begin
      tst_clear_in_violation t = new(name, vif, seed);
      return t;
    end
    "legal_random": begin
      tst_legal_random t = new(name, vif, seed);
      return t;
    end
    "injected_random": begin
      tst_injected_random t = new(name, vif, seed);
      return t;
    end
    "reset_in_operation": begin
      tst_reset_in_operation t = new(name, vif, seed);
      return t;
    end
    "rate_latency": begin
      tst_rate_latency t = new(name, vif, seed);
      return t;
    end
    "saturation": begin
      tst_saturation t = new(name, vif, seed);
      return t;
    end
    "rescale_corners": begin
      tst_rescale_corners t = new(name, vif, seed);
      return t;
    end
    "service_before_apply": begin
      tst_service_before_apply t = new(name, vif, seed);
      return t;
    end
    "recovery_other_class": begin
      tst_recovery_other_class t = new(name, vif, seed);
      return t;
    end
    default: return null;
  endcase
endfunction

/* verilator lint_on WIDTHEXPAND */
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on DECLFILENAME */
