// Tests of the top-level bench. Each drives the block through the controller
// model while the scoreboard compares every output with the reference model;
// each also checks its own figures on the pins, with expected values reasoned
// from the specification and from what the stimulus drove.

// Several classes share this file, and their members are reached through
// handles, which the lint's used-signal analysis does not follow.
/* verilator lint_off DECLFILENAME */
/* verilator lint_off UNUSEDSIGNAL */
// Expected values are written as plain integers and codes and compared at
// 64 bits: the widening is the intent.
/* verilator lint_off WIDTHEXPAND */

class dfs_test;
  string         name;
  int unsigned   seed;
  dfs_vif_t      vif;
  dfs_scoreboard sb;
  dfs_driver     drv;
  dfs_ctrl       ctrl;
  int unsigned   watchdog_cycles;
  bit            need_nonzero;  // every output group must have been non-zero
  bit            need_all_classes;  // the model must have raised every class
  longint        own_checks;
  longint        own_fails;

  function new(string test_name, dfs_vif_t test_vif, int unsigned test_seed);
    name = test_name;
    vif = test_vif;
    seed = test_seed;
    watchdog_cycles = 100000;
    need_nonzero = 0;
    need_all_classes = 0;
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
      $display("[%0d] CHECK FAILED %s: expected 0x%0h got 0x%0h", drv.now(), what, exp, got);
    end
  endfunction

  function void expect_true(string what, bit cond);
    own_checks++;
    if (cond !== 1'b1) begin
      own_fails++;
      $display("[%0d] CHECK FAILED %s", drv.now(), what);
    end
  endfunction

  // The outputs shown in cycle c (recorded by the scoreboard in its middle).
  function dfs_outs_t at(longint c);
    dfs_outs_t none;
    if (!sb.outs_at.exists(c)) begin
      own_checks++;
      own_fails++;
      $display("[%0d] CHECK FAILED no outputs recorded for cycle %0d", drv.now(), c);
      none = '{default: 0};
      return none;
    end
    return sb.outs_at[c];
  endfunction

  function logic [63:0] count_of(longint c, int k);
    dfs_outs_t o = at(c);
    return 64'(o.class_count[k]);
  endfunction

  function logic [63:0] pulse_of(longint c, int k);
    dfs_outs_t o = at(c);
    return 64'(o.err_pulse[k]);
  endfunction

  function logic [63:0] serr_of(longint c, int s);
    dfs_outs_t o = at(c);
    return 64'(o.stream_err[s]);
  endfunction

  function logic [63:0] known_of(longint c, int s);
    dfs_outs_t o = at(c);
    return 64'(o.stream_known[s]);
  endfunction

  function logic [63:0] expect_of(longint c, int s);
    dfs_outs_t o = at(c);
    return 64'(o.stream_expect[s*TB_ADDR_W+:TB_ADDR_W]);
  endfunction

  function logic [63:0] frames_of(longint c, int s);
    dfs_outs_t o = at(c);
    return 64'(o.stream_frames[s*TB_CNT_W+:TB_CNT_W]);
  endfunction

  function logic [63:0] err_addr_of(longint c, int s);
    dfs_outs_t o = at(c);
    return 64'(o.stream_err_addr[s*TB_ADDR_W+:TB_ADDR_W]);
  endfunction

  // Pulses of class k in cycles from..to.
  function int pulses(int k, longint from, longint to);
    int n = 0;
    for (longint c = from; c <= to; c++) begin
      dfs_outs_t o = at(c);
      if (o.err_pulse[k] === 1'b1) n++;
    end
    return n;
  endfunction

  // The pulse vector shown in cycle c must be exactly `mask`.
  function void expect_pulse(string what, longint c, bit [5:0] mask);
    dfs_outs_t o = at(c);
    expect_eq($sformatf("%s: err_pulse in cycle %0d", what, c), 64'(o.err_pulse), 64'(mask));
  endfunction

  // ------------------------------------------------------------ flow

  // Monitor reset, then the configuration applied; the controller starts
  // every stream at its base. Returns the apply's pin cycle.
  task start(dfs_cfg_t cfg, output longint apply_cycle);
    drv.reset(4);
    drv.idle(2);
    apply(cfg, apply_cycle);
    ctrl.start(cfg);
  endtask

  task apply(dfs_cfg_t cfg, output longint apply_cycle);
    drv.set_apply(cfg);
    apply_cycle = drv.now();
    drv.tick();
  endtask

  task send(dfs_txn_t t, output longint pin_cycle);
    drv.send(t, 0, pin_cycle);
  endtask

  function void fail(string why);
    $display("TEST FAILED: %s seed=%0d %s", name, seed, why);
    sb.print_summary();
    $fatal(1, "TEST FAILED: %s", name);
  endfunction

  task watchdog();
    repeat (watchdog_cycles) @(posedge vif.clk);
    fail($sformatf("watchdog: no end after %0d cycles", watchdog_cycles));
  endtask

  task run();
    void'($urandom(seed == 0 ? 32'd1 : seed));
    drv  = new(vif);
    ctrl = new();
    sb   = new(vif);
    fork
      sb.run();
      watchdog();
    join_none
    drv.tick();
    body();
    drv.idle(6);
    finish();
  endtask

  function void finish();
    string why = "";
    sb.print_summary();
    sb.cov.print_summary();
    $display(
        "stimulus: %0d cycles, %0d transfers, %0d stall cycles, %0d resets, %0d applies, %0d clears",
        drv.now(), drv.n_transfers, drv.n_stalls, drv.n_resets, drv.n_applies, drv.n_clears);
    $display("test checks: %0d evaluated, %0d failed", own_checks, own_fails);
    if (sb.checks() == 0) why = {why, " the scoreboard compared nothing;"};
    why = {why, sb.unchecked_groups(need_nonzero)};
    if (sb.mismatches() != 0)
      why = {why, $sformatf(" %0d scoreboard mismatches;", sb.mismatches())};
    if (own_checks == 0) why = {why, " the test checked nothing of its own;"};
    if (own_fails != 0) why = {why, $sformatf(" %0d test checks failed;", own_fails)};
    if (need_all_classes)
      for (int k = 0; k < TB_CLASSES; k++)
      if (sb.model.raised_total[k] == 0) why = {why, $sformatf(" class %0d never raised;", k)};
    if (why != "") fail(why);
    $display("TEST PASSED: %s seed=%0d checks=%0d", name, seed, sb.checks() + own_checks);
    $finish;
  endfunction

  // A configuration with only stream 0 walking a region of `bursts` bursts
  // of code `code`; the other streams legal, disjoint and idle.
  function dfs_cfg_t one_stream_cfg(int code, int bursts, bit map_sel);
    dfs_cfg_t c = dfs_ctrl::random_cfg(map_sel);
    c.code[0] = code;
    c.frame_len[0] = longint'(bursts) * dfs_ctrl::beats(code);
    c.dir[0] = TB_WRITE;
    return c;
  endfunction

  function dfs_txn_t at_addr(int s, longint addr);
    return ctrl.make(s, addr);
  endfunction
endclass

// ------------------------------------------------------------------ tests

// Two write and two read streams interleaved (one of each on the small set),
// several frames each, with both address maps: no error, frames counted at
// every wrap, positions where the controller left them.
class tst_clean_frames extends dfs_test;
  function new(string test_name, dfs_vif_t test_vif, int unsigned test_seed);
    super.new(test_name, test_vif, test_seed);
  endfunction

  task body();
    longint a, n, first_cycle;
    for (int m = 0; m < 2; m++) begin
      dfs_cfg_t c = dfs_ctrl::random_cfg(1'(m));
      longint sent = 0;
      longint claimed_before;
      bit done;
      if (m == 0) start(c, a);
      else begin
        apply(c, a);
        ctrl.start(c);
      end
      first_cycle = a;
      drv.idle(3);
      claimed_before = longint'(at(drv.now() - 1).claimed_count);
      done = 0;
      while (!done) begin
        int s = int'(dfs_driver::rnd(TB_STREAMS));
        drv.send(ctrl.in_order(s), (dfs_driver::rnd(5) == 0) ? int'(1 + dfs_driver::rnd(2)) : 0, n);
        sent++;
        if (dfs_driver::rnd(3) == 0) drv.idle(1);
        done = 1;
        for (int t = 0; t < TB_STREAMS; t++) if (ctrl.wraps[t] < 3) done = 0;
      end
      drv.idle(4);
      n = drv.now() - 1;
      for (int s = 0; s < TB_STREAMS; s++) begin
        expect_eq($sformatf("map %0d stream %0d known", m, s), 64'(known_of(n, s)), 1);
        expect_eq($sformatf("map %0d stream %0d expected address", m, s), expect_of(n, s),
                  64'(ctrl.pos[s]));
        expect_eq($sformatf("map %0d stream %0d frames", m, s), frames_of(n, s),
                  64'(ctrl.wraps[s]));
      end
      expect_eq($sformatf("map %0d claimed transfers", m), 64'(at(n).claimed_count),
                64'(claimed_before + sent));
      expect_eq($sformatf("map %0d no error pulse", m), 64'(pulses(TB_C_JUMP, first_cycle, n
                ) + pulses(TB_C_SHORT, first_cycle, n) + pulses(TB_C_LOST, first_cycle, n) + pulses(
                TB_C_BURST, first_cycle, n) + pulses(TB_C_CONFIG, first_cycle, n) + pulses(
                TB_C_UNPLACED, first_cycle, n)), 0);
      expect_eq($sformatf("map %0d sticky flags", m), 64'(at(n).err_sticky), 0);
      expect_eq($sformatf("map %0d active streams", m), 64'(at(n).stream_active),
                64'((1 << TB_STREAMS) - 1));
    end
  endtask
endclass

// A skipped burst, a repeated burst and a step back: one JUMP each, the
// position following the transfer, the first captured.
class tst_skip_repeat_back extends dfs_test;
  function new(string test_name, dfs_vif_t test_vif, int unsigned test_seed);
    super.new(test_name, test_vif, test_seed);
  endfunction

  task body();
    dfs_cfg_t c = one_stream_cfg(3, 16, 1'($urandom));
    longint a, n, b, nj[3], addr[3];
    start(c, a);
    b = c.base[0];
    for (int i = 0; i < 3; i++) send(ctrl.in_order(0), n);  // base, +8, +16
    addr[0] = b + 32;  // skips base+24
    send(at_addr(0, addr[0]), nj[0]);
    ctrl.advance(0, addr[0], 8);
    send(ctrl.in_order(0), n);  // base+40
    addr[1] = b + 40;  // repeated
    send(at_addr(0, addr[1]), nj[1]);
    ctrl.advance(0, addr[1], 8);
    send(ctrl.in_order(0), n);  // base+48
    addr[2] = b + 32;  // steps back two bursts
    send(at_addr(0, addr[2]), nj[2]);
    ctrl.advance(0, addr[2], 8);
    send(ctrl.in_order(0), n);  // base+40
    drv.idle(5);
    for (int i = 0; i < 3; i++) begin
      expect_pulse($sformatf("jump %0d", i), nj[i] + 3, 6'b000010);
      expect_eq($sformatf("jump %0d: position follows", i), expect_of(nj[i] + 3, 0),
                64'(addr[i] + 8));
      expect_eq($sformatf("jump %0d: error address", i), err_addr_of(nj[i] + 3, 0), 64'(addr[i]));
      expect_eq($sformatf("jump %0d: count", i), 64'(count_of(nj[i] + 3, TB_C_JUMP)), 64'(i + 1));
    end
    n = drv.now() - 1;
    expect_eq("three JUMP pulses in all", 64'(pulses(TB_C_JUMP, a, n)), 3);
    expect_eq("no other class", 64'(at(n).err_sticky), 6'b000010);
    expect_eq("first error class", 64'(at(n).first_err_class), TB_C_JUMP);
    expect_eq("first error stream", 64'(at(n).first_err_stream), 0);
    expect_eq("first error address", 64'(at(n).first_err_addr), 64'(addr[0]));
    expect_eq("first error issue stamp", 64'(at(n).first_err_issue_ts),
              64'(sb.pins_at[nj[0]].issue_ts));
    expect_eq("first error end stamp", 64'(at(n).first_err_end_ts), 64'(sb.pins_at[nj[0]].end_ts));
    expect_eq("stream_err", 64'(at(n).stream_err), 1);
    expect_eq("position after the last", expect_of(n, 0), 64'(b + 48));
  endtask
endclass

// A frame restarted early: SHORT_FRAME, no frame counted; the next full walk
// from the base counts one.
class tst_early_restart extends dfs_test;
  function new(string test_name, dfs_vif_t test_vif, int unsigned test_seed);
    super.new(test_name, test_vif, test_seed);
  endfunction

  task body();
    dfs_cfg_t c = one_stream_cfg(2, 8, 1'($urandom));
    longint a, n, ns, nw;
    start(c, a);
    for (int i = 0; i < 3; i++) send(ctrl.in_order(0), n);  // base, +4, +8
    ctrl.start(c);
    send(ctrl.in_order(0), ns);  // base again, expected base+12
    for (int i = 0; i < 7; i++) send(ctrl.in_order(0), nw);  // base+4 .. base+28, wraps
    drv.idle(5);
    n = drv.now() - 1;
    expect_pulse("restart", ns + 3, 6'b000100);
    expect_eq("short frame count", 64'(count_of(n, TB_C_SHORT)), 1);
    expect_eq("no frame counted at the restart", frames_of(ns + 3, 0), 0);
    expect_eq("no frame before the wrap", frames_of(nw + 2, 0), 0);
    expect_eq("one frame at the wrap", frames_of(nw + 3, 0), 1);
    expect_eq("position at the base after the wrap", expect_of(nw + 3, 0), 64'(c.base[0]));
    expect_eq("no JUMP", 64'(pulses(TB_C_JUMP, a, n)), 0);
    expect_eq("sticky flags", 64'(at(n).err_sticky), 6'b000100);
    expect_eq("first error class", 64'(at(n).first_err_class), TB_C_SHORT);
    expect_eq("first error address", 64'(at(n).first_err_addr), 64'(c.base[0]));
  endtask
endclass

// Abandoned writes in a region: at the expected address (position advances,
// the next burst in order), elsewhere (position unchanged), at the last burst
// (a wrap by an abandoned transfer), before any anchor (no anchor); outside
// any region and of the other direction nothing.
class tst_abandoned_write extends dfs_test;
  function new(string test_name, dfs_vif_t test_vif, int unsigned test_seed);
    super.new(test_name, test_vif, test_seed);
  endfunction

  task body();
    dfs_cfg_t c = one_stream_cfg(3, 8, 1'($urandom));
    dfs_txn_t t;
    longint a, n, nu, ne, nx, nw, no, nd, b;
    start(c, a);
    b = c.base[0];
    // Before any anchor: LOST, position stays unknown.
    t = at_addr(0, b);
    t.outcome = TB_ABANDONED;
    t.reason = 4'd7;
    send(t, nu);
    send(ctrl.in_order(0), n);  // anchors at base
    // At the expected address, with an unknown burst flag: LOST only.
    t = at_addr(0, b + 8);
    t.outcome = TB_ABANDONED;
    t.reason = 4'd1;
    t.burst_flag = TB_RES_UNKNOWN;
    t.code = 0;
    send(t, ne);
    ctrl.advance(0, b + 8, 8);
    send(ctrl.in_order(0), n);  // base+16, in order
    // Elsewhere in the region: LOST, position unchanged.
    t = at_addr(0, b + 40);
    t.outcome = TB_ABANDONED;
    send(t, nx);
    for (int i = 0; i < 4; i++) send(ctrl.in_order(0), n);  // base+24 .. base+48
    // The last burst abandoned: wraps.
    t = at_addr(0, b + 56);
    t.outcome = TB_ABANDONED;
    send(t, nw);
    ctrl.advance(0, b + 56, 8);
    // Outside every region, and a read inside the write region: not claimed.
    t = at_addr(0, b - 64);
    t.outcome = TB_ABANDONED;
    send(t, no);
    t = at_addr(0, b + 8);
    t.outcome = TB_ABANDONED;
    t.dir = TB_READ;
    send(t, nd);
    send(ctrl.in_order(0), n);  // base, in order after the wrap
    drv.idle(5);
    n = drv.now() - 1;
    expect_pulse("abandoned before the anchor", nu + 3, 6'b001000);
    expect_eq("no anchor by an abandoned transfer", 64'(known_of(nu + 3, 0)), 0);
    expect_pulse("abandoned at the expected address", ne + 3, 6'b001000);
    expect_eq("position advanced", expect_of(ne + 3, 0), 64'(b + 16));
    expect_pulse("abandoned elsewhere", nx + 3, 6'b001000);
    expect_eq("position unchanged", expect_of(nx + 3, 0), 64'(b + 24));
    expect_eq("error address elsewhere", err_addr_of(nx + 3, 0), 64'(b + 40));
    expect_pulse("abandoned last burst", nw + 3, 6'b001000);
    expect_eq("wrap by the abandoned burst", frames_of(nw + 3, 0), 1);
    expect_eq("position at the base", expect_of(nw + 3, 0), 64'(b));
    expect_pulse("abandoned outside", no + 3, 6'b000000);
    expect_pulse("abandoned read in a write region", nd + 3, 6'b000000);
    expect_eq("lost count", 64'(count_of(n, TB_C_LOST)), 4);
    expect_eq("sticky flags: LOST only", 64'(at(n).err_sticky), 6'b001000);
    expect_eq("final position", expect_of(n, 0), 64'(b + 8));
    expect_eq("first error address", 64'(at(n).first_err_addr), 64'(b));
    expect_eq("first error class", 64'(at(n).first_err_class), TB_C_LOST);
  endtask
endclass

// A walk of abandoned UNFRAMED transfers through a region: no class, no
// stream error, no first error, every one counted and claimed, and no anchor
// (the position stays unknown). An abandon of another reason then gives
// exactly one LOST. Last, at a known position: an unframed transfer at the
// expected address advances it (and wraps, counting a frame), one elsewhere
// leaves it, and neither raises anything.
class tst_unframed_walk extends dfs_test;
  function new(string test_name, dfs_vif_t test_vif, int unsigned test_seed);
    super.new(test_name, test_vif, test_seed);
  endfunction

  // An unframed write at addr: placed, burst length not resolved.
  function dfs_txn_t unframed_at(longint addr);
    dfs_txn_t t = at_addr(0, addr);
    t.outcome = TB_ABANDONED;
    t.reason = TB_REASON_UNFRAMED;
    t.dir = TB_WRITE;
    t.row_flag = TB_RES_KNOWN;
    t.code = 0;
    t.burst_flag = TB_RES_UNKNOWN;
    return t;
  endfunction

  // Cycles from..to with any class pulse.
  function int pulse_cycles(longint from, longint to);
    int n = 0;
    for (longint cyc = from; cyc <= to; cyc++) if (at(cyc).err_pulse !== 6'b000000) n++;
    return n;
  endfunction

  task body();
    localparam int WALK = 64;
    localparam int BURSTS = 32;  // a frame of 256 beats in bursts of 8
    dfs_cfg_t c = dfs_ctrl::empty_cfg();
    dfs_txn_t t;
    longint   cols = longint'(1) << TB_COL_W;
    longint a, n, b, first, last, nl, lost_addr, nx, ne, nw, nf, nk;
    // Stream 0 alone: a base on the 8-beat grid a little below a column
    // block, so the walk runs past the last column into the next bank.
    b = cols * (1 + dfs_driver::rnd(64)) - 8 * (1 + dfs_driver::rnd(16));
    c.map = TB_MAP_RBC;
    c.enable[0] = 1;
    c.dir[0] = TB_WRITE;
    c.base[0] = b;
    c.frame_len[0] = longint'(BURSTS) * 8;
    c.code[0] = 3;
    start(c, a);
    drv.idle(2);
    // 64 unframed transfers in raster order, one every 1 to 4 cycles, twice
    // round the region.
    for (int i = 0; i < WALK; i++) begin
      send(unframed_at(b + longint'(i % BURSTS) * 8), last);
      if (i == 0) first = last;
      drv.idle(int'(dfs_driver::rnd(4)));
    end
    drv.idle(4);
    n = drv.now() - 1;
    expect_eq("configuration: stream 0 active", 64'(at(a + 2).stream_active), 1);
    expect_eq("walk: no LOST pulse", 64'(pulses(TB_C_LOST, a, n)), 0);
    expect_eq("walk: no class pulse at all", 64'(pulse_cycles(a, n)), 0);
    expect_eq("walk: lost_count", 64'(count_of(n, TB_C_LOST)), 0);
    expect_eq("walk: no sticky flag", 64'(at(n).err_sticky), 0);
    expect_eq("walk: stream_err[0]", 64'(serr_of(n, 0)), 0);
    expect_eq("walk: stream_err_addr[0]", err_addr_of(n, 0), 0);
    expect_eq("walk: first_err_valid", 64'(at(n).first_err_valid), 0);
    expect_eq("walk: txn_count", 64'(at(n).txn_count), 64'(WALK));
    expect_eq("walk: claimed_count", 64'(at(n).claimed_count), 64'(WALK));
    for (longint cyc = first + 3; cyc <= n; cyc++)
      expect_eq($sformatf("walk: no anchor, stream_known[0] in cycle %0d", cyc), 64'(known_of(cyc, 0
                )), 0);
    expect_eq("walk: expected address 0 while unknown", expect_of(n, 0), 0);
    expect_eq("walk: no frame counted while unknown", frames_of(n, 0), 0);
    // An abandon of another reason in the region: one LOST.
    lost_addr = b + dfs_driver::rnd(BURSTS) * 8;
    t = unframed_at(lost_addr);
    t.reason = TB_REASON_DATA_INCOMPLETE;
    send(t, nl);
    drv.idle(4);
    n = drv.now() - 1;
    expect_pulse("DATA_INCOMPLETE: LOST", nl + 3, 6'b001000);
    expect_eq("exactly one LOST pulse", 64'(pulses(TB_C_LOST, a, n)), 1);
    expect_eq("lost_count", 64'(count_of(n, TB_C_LOST)), 1);
    expect_eq("stream_err[0]", 64'(serr_of(n, 0)), 1);
    expect_eq("stream_err_addr[0]", err_addr_of(n, 0), 64'(lost_addr));
    expect_eq("first_err_valid", 64'(at(n).first_err_valid), 1);
    expect_eq("first error LOST", 64'(at(n).first_err_class), TB_C_LOST);
    expect_eq("first error stream", 64'(at(n).first_err_stream), 0);
    expect_eq("first error address", 64'(at(n).first_err_addr), 64'(lost_addr));
    expect_eq("sticky: LOST only", 64'(at(n).err_sticky), 6'b001000);
    expect_eq("txn_count with the LOST", 64'(at(n).txn_count), 64'(WALK + 1));
    expect_eq("claimed_count with the LOST", 64'(at(n).claimed_count), 64'(WALK + 1));
    expect_eq("the LOST does not anchor", 64'(known_of(n, 0)), 0);
    // At a known position: anchor at the base, then unframed at the expected
    // address (advances), in order to the last burst, unframed there (wraps,
    // one frame), unframed elsewhere (unchanged), in order at the base.
    send(at_addr(0, b), nk);
    send(unframed_at(b + 8), ne);
    for (int i = 2; i < BURSTS - 1; i++) send(at_addr(0, b + longint'(i) * 8), n);
    send(unframed_at(b + longint'(BURSTS - 1) * 8), nw);
    send(unframed_at(b + 64), nx);
    send(at_addr(0, b), nf);
    drv.idle(5);
    n = drv.now() - 1;
    expect_eq("anchor on the complete transfer", 64'(known_of(nk + 3, 0)), 1);
    expect_eq("unframed at the expected address: advances", expect_of(ne + 3, 0), 64'(b + 16));
    expect_pulse("unframed at the expected address: nothing", ne + 3, 6'b000000);
    expect_eq("unframed at the last burst: wraps", expect_of(nw + 3, 0), 64'(b));
    expect_eq("no frame before the wrap", frames_of(nw + 2, 0), 0);
    expect_eq("unframed at the last burst: one frame", frames_of(nw + 3, 0), 1);
    expect_pulse("unframed wrap: nothing", nw + 3, 6'b000000);
    expect_eq("unframed elsewhere: still known", 64'(known_of(nx + 3, 0)), 1);
    expect_eq("unframed elsewhere: unchanged", expect_of(nx + 3, 0), 64'(b));
    expect_pulse("unframed elsewhere: nothing", nx + 3, 6'b000000);
    expect_pulse("in order after the wrap", nf + 3, 6'b000000);
    expect_eq("final position", expect_of(n, 0), 64'(b + 8));
    expect_eq("final frames", frames_of(n, 0), 1);
    expect_eq("still exactly one LOST", 64'(count_of(n, TB_C_LOST)), 1);
    expect_eq("no pulse after the LOST", 64'(pulse_cycles(nl + 4, n)), 0);
    expect_eq("final sticky: LOST only", 64'(at(n).err_sticky), 6'b001000);
    expect_eq("stream error address still the LOST", err_addr_of(n, 0), 64'(lost_addr));
    expect_eq("every transfer claimed", 64'(at(n).claimed_count), 64'(WALK + 1 + BURSTS + 2));
  endtask
endclass

// Wrong burst lengths: a wrong code (on the anchor too), burst flag UNKNOWN,
// a code that is no length, flag 3; flag CONFIG with the right code passes;
// a JUMP and a BURST from one transfer.
class tst_wrong_burst extends dfs_test;
  function new(string test_name, dfs_vif_t test_vif, int unsigned test_seed);
    super.new(test_name, test_vif, test_seed);
  endfunction

  task body();
    dfs_cfg_t c = one_stream_cfg(2, 16, 1'($urandom));
    dfs_txn_t t;
    longint a, n, b, nb[4], nok[2], nj;
    start(c, a);
    b = c.base[0];
    t = at_addr(0, b);  // anchor with 8 beats: steps 8
    t.code = 3;
    t.burst_flag = TB_RES_KNOWN;
    send(t, nb[0]);
    t = at_addr(0, b + 8);
    t.burst_flag = TB_RES_KNOWN;
    send(t, nok[0]);
    t = at_addr(0, b + 12);  // flag UNKNOWN: the stream's 4 beats
    t.burst_flag = TB_RES_UNKNOWN;
    send(t, nb[1]);
    t = at_addr(0, b + 16);  // code 0 is no length
    t.code = 0;
    send(t, nb[2]);
    t = at_addr(0, b + 20);  // flag 3 is not a resolution
    t.burst_flag = 2'd3;
    send(t, nb[3]);
    t = at_addr(0, b + 24);
    t.burst_flag = TB_RES_CONFIG;
    send(t, nok[1]);
    t = at_addr(0, b + 40);  // expected +28: JUMP, and 16 beats: BURST
    t.code = 4;
    t.burst_flag = TB_RES_KNOWN;
    send(t, nj);
    drv.idle(5);
    n = drv.now() - 1;
    expect_pulse("wrong code on the anchor", nb[0] + 3, 6'b010000);
    expect_eq("anchor steps by the transfer's beats", expect_of(nb[0] + 3, 0), 64'(b + 8));
    expect_pulse("right code", nok[0] + 3, 6'b000000);
    expect_pulse("burst flag unknown", nb[1] + 3, 6'b010000);
    expect_eq("unknown burst steps by the stream's beats", expect_of(nb[1] + 3, 0), 64'(b + 16));
    expect_pulse("code 0", nb[2] + 3, 6'b010000);
    expect_pulse("flag 3", nb[3] + 3, 6'b010000);
    expect_pulse("flag CONFIG", nok[1] + 3, 6'b000000);
    expect_pulse("jump with burst", nj + 3, 6'b010010);
    expect_eq("position after 16 beats", expect_of(nj + 3, 0), 64'(b + 56));
    expect_eq("burst count", 64'(count_of(n, TB_C_BURST)), 5);
    expect_eq("jump count", 64'(count_of(n, TB_C_JUMP)), 1);
    expect_eq("first error class", 64'(at(n).first_err_class), TB_C_BURST);
    expect_eq("first error address", 64'(at(n).first_err_addr), 64'(b));
  endtask
endclass

// Rows flagged unknown: UNPLACED counted, the streams of that direction lose
// their position (frame count kept), the others keep it, a re-anchor raises
// nothing; nothing is counted before the first apply.
class tst_unknown_rows extends dfs_test;
  function new(string test_name, dfs_vif_t test_vif, int unsigned test_seed);
    super.new(test_name, test_vif, test_seed);
  endfunction

  task body();
    dfs_cfg_t c = dfs_ctrl::random_cfg(1'($urandom));
    dfs_txn_t t;
    longint a, n, n0, nw, nr, n3, nre;
    longint keep_expect[TB_STREAMS];
    c.frame_len[0] = 2 * dfs_ctrl::beats(c.code[0]);
    drv.reset(3);
    drv.idle(2);
    // Before any apply: not counted.
    t = ctrl.make(0, c.base[0]);
    t.row_flag = TB_RES_UNKNOWN;
    send(t, n0);
    drv.idle(4);
    expect_eq("no UNPLACED before the first apply", 64'(at(n0 + 3).err_pulse), 0);
    expect_eq("the transfer counted by the tap", 64'(at(n0 + 3).txn_count), 1);
    apply(c, a);
    ctrl.start(c);
    for (int s = 0; s < TB_STREAMS; s++) send(ctrl.in_order(s), n);
    send(ctrl.in_order(0), n);  // stream 0 wraps: one frame
    drv.idle(4);
    n = drv.now() - 1;
    for (int s = 0; s < TB_STREAMS; s++) keep_expect[s] = ctrl.pos[s];
    expect_eq("stream 0 framed once", frames_of(n, 0), 1);
    // A write with no address.
    t = ctrl.make(0, c.base[0]);
    t.row_flag = TB_RES_UNKNOWN;
    send(t, nw);
    drv.idle(4);
    expect_pulse("unplaced write", nw + 3, 6'b100000);
    for (int s = 0; s < TB_STREAMS; s++) begin
      bit lost = c.dir[s] == TB_WRITE;
      expect_eq($sformatf("after the write, stream %0d known", s), 64'(known_of(nw + 3, s)),
                64'(!lost));
      expect_eq($sformatf("after the write, stream %0d expected", s), expect_of(nw + 3, s),
                lost ? 0 : 64'(keep_expect[s]));
    end
    expect_eq("frame count kept", frames_of(nw + 3, 0), 1);
    // A read whose row flag is the unused CONFIG code.
    t = ctrl.make(1, c.base[1]);
    t.row_flag = TB_RES_CONFIG;
    send(t, nr);
    // Flag 3, a write.
    t = ctrl.make(0, c.base[0]);
    t.row_flag = 2'd3;
    send(t, n3);
    drv.idle(4);
    expect_pulse("unplaced read", nr + 3, 6'b100000);
    for (int s = 0; s < TB_STREAMS; s++)
      expect_eq($sformatf("after the read, stream %0d known", s), 64'(known_of(nr + 3, s)), 0);
    expect_pulse("unplaced, flag 3", n3 + 3, 6'b100000);
    // Re-anchor anywhere on the grid: no error.
    for (int s = 0; s < TB_STREAMS; s++) begin
      ctrl.place(s, ctrl.grid_addr(s));
      send(ctrl.in_order(s), nre);
      send(ctrl.in_order(s), nre);
    end
    drv.idle(5);
    n = drv.now() - 1;
    for (int s = 0; s < TB_STREAMS; s++) begin
      expect_eq($sformatf("stream %0d re-anchored", s), 64'(known_of(n, s)), 1);
      expect_eq($sformatf("stream %0d position", s), expect_of(n, s), 64'(ctrl.pos[s]));
    end
    expect_eq("unplaced count", 64'(count_of(n, TB_C_UNPLACED)), 3);
    expect_eq("sticky: UNPLACED only", 64'(at(n).err_sticky), 6'b100000);
    expect_eq("no stream error", 64'(at(n).stream_err), 0);
    expect_eq("UNPLACED never captured", 64'(at(n).first_err_valid), 0);
  endtask
endclass

// Nonsensical configurations: overlapping regions (both flagged, neither
// judged), C1 to C4 one by one, a stream failing C3 that still overlaps, an
// empty region inside another, touching regions, every stream disabled.
class tst_overlap_regions extends dfs_test;
  function new(string test_name, dfs_vif_t test_vif, int unsigned test_seed);
    super.new(test_name, test_vif, test_seed);
  endfunction

  // Applies c, sends a burst train into stream 0's and 1's regions, and
  // checks the check's verdict on the pins.
  task check_one(string what, dfs_cfg_t c, bit [TB_STREAMS-1:0] bad, bit config_expected,
                 int base_of_first);
    longint a, n, claimed_before;
    bit [TB_STREAMS-1:0] enabled;
    apply(c, a);
    ctrl.start(c);
    drv.idle(3);
    claimed_before = longint'(at(a + 2).claimed_count);
    for (int i = 0; i < 4; i++) begin
      send(ctrl.make(0, c.base[0] + longint'(i) * 4), n);
      send(ctrl.make(1, c.base[1] + longint'(i) * 4), n);
    end
    drv.idle(4);
    foreach (enabled[s]) enabled[s] = c.enable[s];
    expect_eq({what, ": CONFIG pulse"}, 64'(pulse_of(a + 2, TB_C_CONFIG)), 64'(config_expected));
    expect_eq({what, ": no CONFIG pulse before"}, 64'(pulse_of(a + 1, TB_C_CONFIG)), 0);
    expect_eq({what, ": stream_cfg_err"}, 64'(at(a + 2).stream_cfg_err), 64'(bad));
    expect_eq({what, ": stream_active"}, 64'(at(a + 2).stream_active), 64'(enabled & ~bad));
    expect_eq({what, ": cfg_applied"}, 64'(at(a + 2).cfg_applied), 1);
    // Only streams that passed claim anything: 4 transfers each.
    expect_eq({what, ": claimed"}, 64'(at(drv.now() - 1).claimed_count),
              64'(claimed_before + 4 * ((bad[0] || !c.enable[0] ? 0 : 1) +
                                        (bad[1] || !c.enable[1] ? 0 : 1))));
    if (base_of_first >= 0) begin
      expect_eq({what, ": first error class"}, 64'(at(a + 2).first_err_class), TB_C_CONFIG);
      expect_eq({what, ": first error stream"}, 64'(at(a + 2).first_err_stream),
                64'(base_of_first));
      expect_eq({what, ": first error address"}, 64'(at(a + 2).first_err_addr),
                64'(c.base[base_of_first]));
      expect_eq({what, ": first error stamps"}, 64'({
                at(a + 2).first_err_issue_ts, at(a + 2).first_err_end_ts}), 0);
    end
    drv.set_clear();
    drv.tick();
  endtask

  task body();
    dfs_cfg_t good = dfs_ctrl::random_cfg(1'($urandom));
    dfs_cfg_t c;
    longint a, n;
    bit [TB_STREAMS-1:0] none = '0;
    bit [TB_STREAMS-1:0] s0 = 1, s1 = 2, both = 3;
    good.code[0] = 2;
    good.code[1] = 2;
    good.frame_len[0] = 64;
    good.frame_len[1] = 64;
    good.dir[0] = TB_WRITE;
    good.dir[1] = TB_READ;
    start(good, a);
    drv.idle(3);
    expect_eq("legal configuration: no CONFIG", 64'(at(a + 2).err_pulse), 0);
    // Overlap, different directions.
    c = good;
    c.base[1] = c.base[0] + 32;
    c.frame_len[1] = 64;
    check_one("overlap", c, both, 1, 0);
    // C1: a code that is no length.
    c = good;
    c.code[0] = 5;
    check_one("C1", c, s0, 1, 0);
    // C2: an empty region.
    c = good;
    c.frame_len[1] = 0;
    check_one("C2", c, s1, 1, 1);
    // C3: a length that is no multiple of the burst.
    c = good;
    c.frame_len[0] = 66;
    check_one("C3", c, s0, 1, 0);
    // C4: the region runs past the address space.
    c = good;
    c.base[1] = TB_ADDR_SPACE - 32;
    c.frame_len[1] = 64;
    check_one("C4", c, s1, 1, 1);
    // A stream failing C3 still overlaps.
    c = good;
    c.frame_len[0] = 66;
    c.base[1] = c.base[0] + 60;
    check_one("C3 and overlap", c, both, 1, 0);
    // An empty region inside another overlaps nothing.
    c = good;
    c.base[0] = c.base[1] + 16;
    c.frame_len[0] = 0;
    check_one("empty region inside another", c, s0, 1, 0);
    // Touching regions do not overlap.
    c = good;
    c.base[1] = c.base[0] + c.frame_len[0];
    check_one("touching regions", c, none, 0, -1);
    // Every stream disabled: nothing raised, nothing judged.
    c = good;
    for (int s = 0; s < TB_STREAMS; s++) c.enable[s] = 0;
    check_one("all disabled", c, none, 0, -1);
    n = drv.now() - 1;
    expect_eq("config count since the last clear", 64'(count_of(n, TB_C_CONFIG)), 0);
    expect_eq("no transfer class",
              64'(sb.model.raised_total[TB_C_JUMP] +
                                       sb.model.raised_total[TB_C_SHORT] +
                                       sb.model.raised_total[TB_C_LOST] +
                                       sb.model.raised_total[TB_C_BURST]),
              0);
    expect_eq("CONFIG raised by seven checks", 64'(sb.model.raised_total[TB_C_CONFIG]), 7);
  endtask
endclass

// Late attach: a reset released in the middle of a frame while traffic runs;
// transfers in the pipeline at the reset are lost, nothing is judged before
// the apply, the first transfer after it anchors mid-frame, the wrap counts.
class tst_late_attach extends dfs_test;
  function new(string test_name, dfs_vif_t test_vif, int unsigned test_seed);
    super.new(test_name, test_vif, test_seed);
  endfunction

  task body();
    dfs_cfg_t c = one_stream_cfg(3, 12, 1'($urandom));
    longint a, n, nj1, nj2, r, na, nw;
    dfs_outs_t o;
    start(c, a);
    for (int i = 0; i < 3; i++) send(ctrl.in_order(0), n);
    // Two JUMPs still in the pipeline when the reset comes: one at each of
    // the two edges after its sampling.
    send(at_addr(0, c.base[0] + 80), nj1);
    send(at_addr(0, c.base[0] + 40), nj2);
    drv.nxt.rst_n = 0;
    r = drv.now();
    drv.n_resets++;
    // During the reset the controller goes on; an apply in its last cycle
    // is ignored.
    send(ctrl.in_order(0), n);
    drv.set_apply(c);
    send(ctrl.in_order(0), n);
    drv.nxt.rst_n = 1;
    for (int i = 0; i < 3; i++) send(ctrl.in_order(0), n);
    drv.idle(2);
    // The apply, with the first transfer after the attach in its cycle: the
    // controller is mid-frame.
    drv.set_apply(c);
    drv.set_txn(ctrl.in_order(0));
    na = drv.now();
    drv.tick();
    while (ctrl.pos[0] != c.base[0]) send(ctrl.in_order(0), nw);
    send(ctrl.in_order(0), n);
    drv.idle(5);
    n = drv.now() - 1;
    for (longint cyc = r + 1; cyc <= r + 2; cyc++) begin
      o = at(cyc);
      expect_eq($sformatf("every output 0 in cycle %0d, after a reset edge", cyc - r), 64'({
                o.cfg_applied,
                o.stream_active,
                o.stream_known,
                o.stream_err,
                o.err_sticky,
                o.txn_count,
                o.claimed_count,
                o.first_err_valid,
                o.err_pulse
                }), 0);
      expect_eq("expected address 0 after a reset edge", expect_of(cyc, 0), 0);
      expect_eq("error address 0 after a reset edge", err_addr_of(cyc, 0), 0);
    end
    expect_eq("an apply during reset is ignored", 64'(at(r + 3).cfg_applied), 0);
    expect_eq("pipeline order", 64'(nj2 + 1), 64'(r));
    expect_eq("JUMPs in the pipeline lost", 64'(pulses(TB_C_JUMP, a, n)), 0);
    expect_eq("nothing claimed before the apply", 64'(at(na + 2).claimed_count), 0);
    expect_eq("the anchor after the apply", 64'(known_of(na + 3, 0)), 1);
    expect_eq("anchored mid-frame", expect_of(na + 3, 0), 64'(c.base[0] + 72));
    expect_eq("one frame at the wrap", frames_of(nw + 3, 0), 1);
    expect_eq("no frame before it", frames_of(nw + 2, 0), 0);
    expect_eq("no error at all", 64'(at(n).err_sticky), 0);
    expect_eq("position", expect_of(n, 0), 64'(ctrl.pos[0]));
  endtask
endclass

// cfg_apply in the middle of a run: the transfer on the pins in cycle a-1 is
// judged under the old configuration (its JUMP raised with the new check's
// CONFIG), its position update overridden by the restart; the one in cycle a
// anchors under the new one; status and stream errors kept. Then applies in
// consecutive cycles.
class tst_apply_mid_run extends dfs_test;
  function new(string test_name, dfs_vif_t test_vif, int unsigned test_seed);
    super.new(test_name, test_vif, test_seed);
  endfunction

  task body();
    dfs_cfg_t ca = one_stream_cfg(3, 4, 1'($urandom));
    dfs_cfg_t cb, cc, cd;
    longint a, n, n_old, a2, b1, b2, a3, a4, n3, n4;
    start(ca, a);
    b1 = ca.base[0];
    for (int i = 0; i < 4; i++) send(ctrl.in_order(0), n);  // a full frame
    send(ctrl.in_order(0), n);  // base, in order: expected base+8
    // Cycle a-1: a JUMP under the old configuration.
    send(at_addr(0, b1 + 24), n_old);
    // Cycle a: the new configuration, stream 0 elsewhere, stream 1 failing C1.
    cb = ca;
    b2 = ca.base[0] + 4096;
    cb.base[0] = b2;
    cb.frame_len[0] = 64;
    cb.code[1] = 0;
    drv.set_apply(cb);
    ctrl.start(cb);
    drv.set_txn(at_addr(0, b2 + 16));
    a2 = drv.now();
    drv.tick();
    send(at_addr(0, b2 + 24), n);
    drv.idle(5);
    expect_eq("apply right after the JUMP", 64'(a2), 64'(n_old + 1));
    expect_pulse("old transfer's JUMP with the new CONFIG", a2 + 2, 6'b000011);
    expect_eq("one frame before the apply", frames_of(a2 + 1, 0), 1);
    expect_eq("restart: unknown", 64'(known_of(a2 + 2, 0)), 0);
    expect_eq("restart: expected 0", expect_of(a2 + 2, 0), 0);
    expect_eq("restart: frames 0", frames_of(a2 + 2, 0), 0);
    expect_eq("anchor under the new configuration", 64'(known_of(a2 + 3, 0)), 1);
    expect_eq("anchor position", expect_of(a2 + 3, 0), 64'(b2 + 24));
    expect_pulse("the anchor raises nothing", a2 + 3, 6'b000000);
    expect_eq("stream error kept", 64'(serr_of(a2 + 4, 0)), 1);
    expect_eq("stream error address kept", err_addr_of(a2 + 4, 0), 64'(b1 + 24));
    expect_eq("jump count kept", 64'(count_of(a2 + 4, TB_C_JUMP)), 1);
    expect_eq("stream 1 refused", 64'(at(a2 + 2).stream_cfg_err), 2);
    // Consecutive applies: both taken, each restarts.
    cc = ctrl.cfg;
    cc.base[0] = b2 + 8192;
    cc.code[1] = 6;
    cd = cc;
    cd.base[0] = b2 + 16384;
    cd.code[1] = 7;
    drv.set_apply(cc);
    drv.set_txn(at_addr(0, cc.base[0]));
    a3 = drv.now();
    drv.tick();
    drv.set_apply(cd);
    drv.set_txn(at_addr(0, cd.base[0] + 8));
    a4 = drv.now();
    drv.tick();
    ctrl.start(cd);
    drv.idle(5);
    n = drv.now() - 1;
    expect_pulse("first of two applies", a3 + 2, 6'b000001);
    expect_pulse("second of two applies", a4 + 2, 6'b000001);
    expect_eq("the first apply's anchor overridden", 64'(known_of(a4 + 2, 0)), 0);
    expect_eq("the second apply's anchor", 64'(known_of(a4 + 3, 0)), 1);
    expect_eq("its position", expect_of(a4 + 3, 0), 64'(cd.base[0] + 16));
    expect_eq("config count", 64'(count_of(n, TB_C_CONFIG)), 3);
    expect_eq("stream error still kept", 64'(serr_of(n, 0)), 1);
  endtask
endclass

// clear_sticky in the cycle an error is decided: the new error wins (sticky,
// count 1, captured); a clear in the cycle after: cleared. The same for a
// CONFIG decided in the check cycle.
class tst_clear_same_cycle extends dfs_test;
  function new(string test_name, dfs_vif_t test_vif, int unsigned test_seed);
    super.new(test_name, test_vif, test_seed);
  endfunction

  task body();
    dfs_cfg_t c = one_stream_cfg(2, 64, 1'($urandom));
    dfs_cfg_t bad;
    longint a, n, nj, nm, b, ab;
    start(c, a);
    b = c.base[0];
    send(ctrl.in_order(0), n);  // anchor at base
    send(at_addr(0, b + 40), n);  // JUMP
    send(at_addr(0, b + 80), n);  // JUMP
    drv.idle(4);
    expect_eq("two JUMPs before the clear", 64'(count_of(drv.now() - 1, TB_C_JUMP)), 2);
    // A JUMP decided in S2 in cycle nj+2, the clear in that cycle.
    send(at_addr(0, b + 120), nj);
    drv.tick();
    drv.set_clear();
    expect_eq("clear cycle is the decision cycle", 64'(drv.now()), 64'(nj + 2));
    drv.tick();
    drv.idle(3);
    expect_pulse("the error's pulse", nj + 3, 6'b000010);
    expect_eq("sticky set", 64'(at(nj + 3).err_sticky), 6'b000010);
    expect_eq("count 1", 64'(count_of(nj + 3, TB_C_JUMP)), 1);
    expect_eq("captured", 64'(at(nj + 3).first_err_valid), 1);
    expect_eq("captured address", 64'(at(nj + 3).first_err_addr), 64'(b + 120));
    expect_eq("transfers counted afresh", 64'(at(nj + 3).txn_count), 1);
    expect_eq("claimed counted afresh", 64'(at(nj + 3).claimed_count), 1);
    expect_eq("stream error set", 64'(serr_of(nj + 3, 0)), 1);
    // A JUMP, the clear in the cycle after its decision.
    send(at_addr(0, b + 200), nm);
    drv.idle(2);
    drv.set_clear();
    expect_eq("clear cycle after the decision", 64'(drv.now()), 64'(nm + 3));
    drv.tick();
    drv.idle(3);
    expect_pulse("the second error's pulse", nm + 3, 6'b000010);
    expect_eq("sticky cleared", 64'(at(nm + 4).err_sticky), 0);
    expect_eq("count cleared", 64'(count_of(nm + 4, TB_C_JUMP)), 0);
    expect_eq("capture cleared", 64'(at(nm + 4).first_err_valid), 0);
    expect_eq("capture address cleared", 64'(at(nm + 4).first_err_addr), 0);
    expect_eq("stream error cleared", 64'(serr_of(nm + 4, 0)), 0);
    expect_eq("stream error address kept", err_addr_of(nm + 4, 0), 64'(b + 200));
    expect_eq("frames and position kept", expect_of(nm + 4, 0), 64'(b + 204));
    // CONFIG decided in the check cycle ab+1, the clear there.
    bad = ctrl.cfg;
    bad.code[1] = 0;
    apply(bad, ab);
    drv.set_clear();
    drv.tick();
    drv.idle(3);
    expect_pulse("CONFIG pulse", ab + 2, 6'b000001);
    expect_eq("CONFIG counted 1", 64'(count_of(ab + 2, TB_C_CONFIG)), 1);
    expect_eq("CONFIG captured", 64'(at(ab + 2).first_err_class), TB_C_CONFIG);
    expect_eq("CONFIG stream", 64'(at(ab + 2).first_err_stream), 1);
    n = drv.now() - 1;
    expect_eq("sticky CONFIG", 64'(at(n).err_sticky), 6'b000001);
  endtask
endclass

// Random traffic on every stream with injected faults of every kind,
// back-pressure, gaps, cfg_apply (legal and not), clear_sticky, configuration
// pins changing between applies, and monitor resets in operation.
class tst_random_faults extends dfs_test;
  int n_txn;

  function new(string test_name, dfs_vif_t test_vif, int unsigned test_seed);
    super.new(test_name, test_vif, test_seed);
    need_nonzero = 1;
    need_all_classes = 1;
    n_txn = 6000;
    watchdog_cycles = 200000;
  endfunction

  // A random configuration, now and then nonsensical.
  function dfs_cfg_t pick_cfg();
    dfs_cfg_t c = dfs_ctrl::random_cfg(1'($urandom));
    int s = int'(dfs_driver::rnd(TB_STREAMS));
    case (dfs_driver::rnd(
        12
    ))
      0: c.code[s] = (dfs_driver::rnd(2) == 0) ? 0 : 5 + int'(dfs_driver::rnd(3));
      1: c.frame_len[s] = 0;
      2: c.frame_len[s] += 1;
      3: c.base[s] = TB_ADDR_SPACE - dfs_driver::rnd(c.frame_len[s]);
      4: c.base[s] = c.base[(s+1)%TB_STREAMS] + dfs_driver::rnd(8);
      5: c.enable[s] = 0;
      6: for (int t = 0; t < TB_STREAMS; t++) c.enable[t] = 0;
      7: c.dir[s] = !c.dir[s];
      default: ;
    endcase
    return c;
  endfunction

  // The reason of an abandoned transfer: UNFRAMED (no class) half the time,
  // else any other code, those the producer uses and those it does not.
  function bit [3:0] abandon_reason();
    bit [3:0] reason;
    if (dfs_driver::rnd(2) == 0) return TB_REASON_UNFRAMED;
    do reason = 4'(1 + dfs_driver::rnd(15)); while (reason == TB_REASON_UNFRAMED);
    return reason;
  endfunction

  // One transfer of stream s: in order, or one of the faults.
  function dfs_txn_t pick_txn(int s);
    dfs_txn_t t;
    longint   bt = dfs_ctrl::beats(ctrl.cfg.code[s]);
    int       kind = int'(dfs_driver::rnd(100));
    if (kind < 65) return ctrl.in_order(s);
    t = ctrl.make(s, ctrl.pos[s]);
    if (kind < 69) t.addr = ctrl.pos[s] + bt * (1 + dfs_driver::rnd(3));  // skip
    else if (kind < 72) t.addr = ctrl.last_addr[s];  // repeat
    else if (kind < 75) t.addr = ctrl.pos[s] - bt * (1 + dfs_driver::rnd(3));  // step back
    else if (kind < 78) t.addr = ctrl.cfg.base[s];  // restart early
    else if (kind < 81) begin
      // A hole at the expected address, or an unframed transfer there.
      t.outcome = TB_ABANDONED;
      t.reason  = abandon_reason();
    end else if (kind < 83) begin
      t.outcome = TB_ABANDONED;
      t.reason  = abandon_reason();
      t.addr    = ctrl.grid_addr(s);
    end else if (kind < 86) t.code = 1 + int'(dfs_driver::rnd(4));  // maybe a wrong code
    else if (kind < 88) t.burst_flag = 2'(dfs_driver::rnd(4));
    else if (kind < 90)
      t.row_flag = (dfs_driver::rnd(2) == 0) ? TB_RES_UNKNOWN : 2'(2 + dfs_driver::rnd(2));
    else if (kind < 93) t.addr = dfs_driver::rnd(TB_ADDR_SPACE);  // anywhere
    else if (kind < 95) t.dir = !t.dir;
    else if (kind < 97) t.addr = ctrl.grid_addr(s);
    else begin
      t.outcome = 1'($urandom);
      t.reason = 4'($urandom);
      t.code = int'(dfs_driver::rnd(8));
      t.burst_flag = 2'($urandom);
      t.row_flag = 2'($urandom);
      t.addr = dfs_driver::rnd(TB_ADDR_SPACE);
    end
    if (t.addr < 0) t.addr = 0;
    if (t.addr >= TB_ADDR_SPACE) t.addr = TB_ADDR_SPACE - 1;
    // The controller goes on from where this transfer left it, as a real one would.
    if (t.row_flag == TB_RES_KNOWN && t.addr >= ctrl.cfg.base[s] && t.addr < ctrl.region_end(s))
      ctrl.advance(s, t.addr, (t.code >= 1 && t.code <= 4) ? dfs_ctrl::beats(t.code) : bt);
    return t;
  endfunction

  task body();
    dfs_cfg_t c = dfs_ctrl::random_cfg(1'($urandom));
    longint a, n;
    start(c, a);
    drv.scramble_cfg = 1;
    for (int i = 0; i < n_txn; i++) begin
      int s = int'(dfs_driver::rnd(TB_STREAMS));
      int stall = (dfs_driver::rnd(10) == 0) ? int'(1 + dfs_driver::rnd(3)) : 0;
      int ev = int'(dfs_driver::rnd(1000));
      if (ev < 4) begin
        // Monitor reset in operation; the controller goes on, then applies.
        drv.nxt.rst_n = 0;
        drv.n_resets++;
        repeat (int'(1 + dfs_driver::rnd(4))) drv.send(ctrl.in_order(s), 0, n);
        drv.nxt.rst_n = 1;
        repeat (int'(dfs_driver::rnd(8))) drv.send(ctrl.in_order(s), 0, n);
        drv.set_apply(ctrl.cfg);
      end else if (ev < 14) begin
        dfs_cfg_t nc = pick_cfg();
        drv.set_apply(nc);
        ctrl.start(nc);
        if (dfs_driver::rnd(4) == 0) begin
          // Another apply in the next cycle.
          drv.tick();
          nc = pick_cfg();
          drv.set_apply(nc);
          ctrl.start(nc);
        end
      end
      if (dfs_driver::rnd(60) == 0) drv.set_clear();
      drv.send(pick_txn(s), stall, n);
      if (dfs_driver::rnd(4) == 0) drv.idle(int'(1 + dfs_driver::rnd(3)));
    end
    drv.scramble_cfg = 0;
    drv.idle(5);
    n = drv.now() - 1;
    // The design's counters since the last clear never exceed the
    // transfers the stimulus put on the tap.
    expect_true("transfers counted no more than driven", longint'(at(n
                ).txn_count) <= drv.n_transfers);
    expect_true("claimed no more than counted", at(n).claimed_count <= at(n).txn_count);
  endtask
endclass

// A transfer every cycle for a long train, with faults at known cycles:
// transfers judged per clock (target 1) and the latency from the transfer on
// the pins to its error pulse (the specification's 3 cycles), both printed.
class tst_rate_latency extends dfs_test;
  function new(string test_name, dfs_vif_t test_vif, int unsigned test_seed);
    super.new(test_name, test_vif, test_seed);
  endfunction

  task body();
    localparam int TRAIN = 600;
    localparam int FAULTS = 12;
    dfs_cfg_t c = dfs_ctrl::random_cfg(1'($urandom));
    longint a, n, first, last;
    longint clocks;
    longint fault_cycle[$];
    longint judged;
    int lat_min, lat_max, measured;
    real rate;
    // At least four bursts per region, so a burst off the walk always exists.
    for (int s = 0; s < TB_STREAMS; s++)
      if (c.frame_len[s] < 4 * dfs_ctrl::beats(c.code[s]))
        c.frame_len[s] = 4 * dfs_ctrl::beats(c.code[s]);
    start(c, a);
    drv.idle(3);
    first = -1;
    for (int i = 0; i < TRAIN; i++) begin
      int s = i % TB_STREAMS;
      dfs_txn_t t;
      if (i % (TRAIN / FAULTS) == TRAIN / FAULTS / 2) begin
        // A burst off the walk, neither the expected address nor the base:
        // one JUMP, and the walk goes on from it.
        longint bt = dfs_ctrl::beats(c.code[s]);
        longint addr;
        do addr = ctrl.grid_addr(s); while (addr == ctrl.pos[s] || addr == c.base[s]);
        t = ctrl.make(s, addr);
        ctrl.advance(s, addr, bt);
        drv.set_txn(t);
        fault_cycle.push_back(drv.now());
        last = drv.now();
        drv.tick();
      end else begin
        drv.set_txn(ctrl.in_order(s));
        if (first < 0) first = drv.now();
        last = drv.now();
        drv.tick();
      end
    end
    drv.idle(6);
    // Judged per clock: claims in the cycles the train's verdicts show.
    judged = longint'(at(last + 3).claimed_count) - longint'(at(first + 2).claimed_count);
    clocks = last - first + 1;
    rate   = real'(judged) / real'(clocks);
    $display("rate: %0d transfers judged in %0d clocks: %0.3f per clock (target 1)", judged,
             clocks, rate);
    for (longint cyc = first + 3; cyc <= last + 3; cyc++)
      expect_eq($sformatf("one transfer judged in cycle %0d", cyc), 64'(at(cyc).claimed_count - at(
                cyc - 1).claimed_count), 1);
    expect_true("transfers judged per clock at least 1", rate >= 1.0);
    lat_min  = 1000;
    lat_max  = -1;
    measured = 0;
    foreach (fault_cycle[i]) begin
      int lat = -1;
      for (int d = 1; d <= 8 && lat < 0; d++)
      if (pulse_of(fault_cycle[i] + d, TB_C_JUMP) === 1'b1) lat = d;
      expect_eq($sformatf("latency of the fault in cycle %0d", fault_cycle[i]), 64'(lat), 3);
      if (lat >= 0) begin
        measured++;
        if (lat < lat_min) lat_min = lat;
        if (lat > lat_max) lat_max = lat;
      end
    end
    $display("latency: %0d faults, transfer to error pulse %0d to %0d cycles (specification: 3)",
             measured, lat_min, lat_max);
    expect_eq("faults measured", 64'(measured), 64'(FAULTS));
    n = drv.now() - 1;
    expect_eq("one JUMP per fault", 64'(count_of(n, TB_C_JUMP)), 64'(FAULTS));
    expect_eq("nothing else", 64'(at(n).err_sticky), 6'b000010);
  endtask
endclass

// Every counter at saturation: a region of one burst where each transfer is
// a wrap and has the wrong burst length, one transfer per cycle, 2**CNT_W + 2
// of them. The frame count, the BURST count, txn_count and claimed_count
// climb by one per transfer and stop at 2**CNT_W-1, never wrapping.
class tst_counter_saturation extends dfs_test;
  function new(string test_name, dfs_vif_t test_vif, int unsigned test_seed);
    super.new(test_name, test_vif, test_seed);
    watchdog_cycles = 300000;
  endfunction

  // After k transfers a saturating count reads k, held at the maximum.
  static function longint sat(longint k);
    return (k > TB_CNT_MAX) ? TB_CNT_MAX : k;
  endfunction

  // The four counters the train moves, as shown in cycle c, after k transfers.
  function void expect_counts(string what, longint c, longint k);
    dfs_outs_t o = at(c);
    expect_eq({what, ": frames"}, frames_of(c, 0), 64'(sat(k)));
    expect_eq({what, ": BURST count"}, 64'(o.class_count[TB_C_BURST]), 64'(sat(k)));
    expect_eq({what, ": txn_count"}, 64'(o.txn_count), 64'(sat(k)));
    expect_eq({what, ": claimed_count"}, 64'(o.claimed_count), 64'(sat(k)));
  endfunction

  task body();
    // Stream 0: code 1 (2 beats), a frame of one burst.
    dfs_cfg_t c = one_stream_cfg(1, 1, 1'($urandom));
    dfs_txn_t t;
    longint a, n, first, last;
    longint total = TB_CNT_MAX + 3;
    start(c, a);
    drv.idle(3);
    // 4 beats at the base: BURST (the anchor included), and the step runs
    // past the end, so every transfer wraps back to the base.
    t = at_addr(0, c.base[0]);
    t.code = 2;
    t.burst_flag = TB_RES_KNOWN;
    first = drv.now();
    for (longint i = 0; i < total; i++) begin
      drv.set_txn(t);
      last = drv.now();
      drv.tick();
    end
    drv.idle(5);
    n = drv.now() - 1;
    // Transfer i (from 0) is on the pins in cycle first+i and shows in cycle
    // first+i+3 with i+1 transfers counted.
    expect_counts("after the first transfer", first + 3, 1);
    expect_counts("one below the maximum", first + TB_CNT_MAX + 1, TB_CNT_MAX - 1);
    expect_counts("at the maximum", first + TB_CNT_MAX + 2, TB_CNT_MAX);
    expect_counts("one transfer past the maximum", first + TB_CNT_MAX + 3, TB_CNT_MAX + 1);
    expect_counts("after the last transfer", last + 3, total);
    expect_counts("at the end", n, total);
    expect_eq("a BURST pulse in every judging cycle", 64'(pulses(TB_C_BURST, first + 3, last + 3)),
              64'(total));
    expect_eq("position known", 64'(known_of(n, 0)), 1);
    expect_eq("position at the base", expect_of(n, 0), 64'(c.base[0]));
    expect_eq("BURST only", 64'(at(n).err_sticky), 6'b010000);
  endtask
endclass

// The edges of the address space: a region based at address 0 and one ending
// exactly at 2**ADDR_W are legal (C4 fails only past it); an abandoned transfer
// at address 0 before any anchor leaves the position unknown; walks through
// both regions wrap, at the top where the next address needs ADDR_W+1 bits;
// the top region moved one beat up is refused.
class tst_address_space_edges extends dfs_test;
  function new(string test_name, dfs_vif_t test_vif, int unsigned test_seed);
    super.new(test_name, test_vif, test_seed);
  endfunction

  task body();
    dfs_cfg_t c = dfs_ctrl::random_cfg(1'($urandom));
    dfs_cfg_t up;
    dfs_txn_t t;
    longint a, a2, n, nu, nw0, nw1, nj, nr;
    longint top = TB_ADDR_SPACE - 32;
    for (int s = 2; s < TB_STREAMS; s++) c.enable[s] = 0;
    // Stream 0 writes 4 bursts of 4 beats from address 0; stream 1 reads 4
    // bursts of 8 beats up to the top of the address space.
    c.dir[0] = TB_WRITE;
    c.code[0] = 2;
    c.frame_len[0] = 16;
    c.base[0] = 0;
    c.dir[1] = TB_READ;
    c.code[1] = 3;
    c.frame_len[1] = 32;
    c.base[1] = top;
    start(c, a);
    drv.idle(3);
    expect_pulse("both regions legal", a + 2, 6'b000000);
    expect_eq("both streams active", 64'(at(a + 2).stream_active), 64'(2'b11));
    expect_eq("no stream refused", 64'(at(a + 2).stream_cfg_err), 0);
    // Stream 0: a hole at address 0 before any anchor.
    t = at_addr(0, 0);
    t.outcome = TB_ABANDONED;
    send(t, nu);
    // Stream 0 in order: 0, 4, 8, 12, the last wraps to 0.
    for (int i = 0; i < 4; i++) send(ctrl.in_order(0), nw0);
    // Stream 1 in order: top, +8, +16, +24, the last wraps (next 2**ADDR_W).
    for (int i = 0; i < 4; i++) send(ctrl.in_order(1), nw1);
    send(ctrl.in_order(1), n);  // top, expected top+8 after it
    // The last beat of the address space: JUMP, and the step wraps.
    t = at_addr(1, TB_ADDR_SPACE - 1);
    send(t, nj);
    ctrl.place(1, top);
    send(ctrl.in_order(1), n);  // top, in order after the wrap
    drv.idle(5);
    expect_pulse("hole at address 0", nu + 3, 6'b001000);
    expect_eq("no anchor by the hole at address 0", 64'(known_of(nu + 3, 0)), 0);
    expect_eq("expected address 0 while unknown", expect_of(nu + 3, 0), 0);
    expect_eq("stream 0 anchored at 0", 64'(known_of(nu + 4, 0)), 1);
    expect_eq("stream 0 next after the anchor", expect_of(nu + 4, 0), 4);
    expect_eq("stream 0 no frame before its wrap", frames_of(nw0 + 2, 0), 0);
    expect_eq("stream 0 one frame at its wrap", frames_of(nw0 + 3, 0), 1);
    expect_eq("stream 0 back at address 0", expect_of(nw0 + 3, 0), 0);
    expect_eq("stream 0 known at address 0", 64'(known_of(nw0 + 3, 0)), 1);
    expect_eq("stream 1 before its wrap", expect_of(nw1 + 2, 1), 64'(top + 24));
    expect_eq("stream 1 no frame before its wrap", frames_of(nw1 + 2, 1), 0);
    expect_eq("stream 1 one frame at the top", frames_of(nw1 + 3, 1), 1);
    expect_eq("stream 1 back at its base", expect_of(nw1 + 3, 1), 64'(top));
    expect_pulse("jump to the last beat", nj + 3, 6'b000010);
    expect_eq("the last beat's step wraps", expect_of(nj + 3, 1), 64'(top));
    expect_eq("a second frame at the top", frames_of(nj + 3, 1), 2);
    expect_eq("error address the last beat", err_addr_of(nj + 3, 1), 64'(TB_ADDR_SPACE - 1));
    n = drv.now() - 1;
    expect_eq("in order after the wrap", expect_of(n, 1), 64'(top + 8));
    expect_eq("LOST and JUMP only", 64'(at(n).err_sticky), 6'b001010);
    expect_eq("one LOST", 64'(count_of(n, TB_C_LOST)), 1);
    expect_eq("one JUMP", 64'(count_of(n, TB_C_JUMP)), 1);
    expect_eq("claimed: the hole, 4 of stream 0, 7 of stream 1", 64'(at(n).claimed_count), 12);
    expect_eq("first error: the hole", 64'(at(n).first_err_class), TB_C_LOST);
    expect_eq("first error at address 0", 64'(at(n).first_err_addr), 0);
    expect_eq("first error stream 0", 64'(at(n).first_err_stream), 0);
    // One beat higher the top region runs past the address space: C4.
    up = c;
    up.base[1] = top + 1;
    apply(up, a2);
    ctrl.start(up);
    drv.idle(3);
    t = at_addr(1, top + 8);
    send(t, nr);
    drv.idle(4);
    expect_pulse("top region one beat past: CONFIG", a2 + 2, 6'b000001);
    expect_eq("stream 1 refused", 64'(at(a2 + 2).stream_cfg_err), 64'(2'b10));
    expect_eq("stream 0 still active", 64'(at(a2 + 2).stream_active), 64'(2'b01));
    expect_eq("nothing claimed in the refused region", 64'(at(nr + 3).claimed_count), 12);
    expect_pulse("the refused stream judges nothing", nr + 3, 6'b000000);
  endtask
endclass

function automatic dfs_test dfs_make_test(string name, dfs_vif_t vif, int unsigned seed);
  case (name)
    "clean_frames": begin
      tst_clean_frames t = new(name, vif, seed);
      return t;
    end
    "skip_repeat_back": begin
      tst_skip_repeat_back t = new(name, vif, seed);
      return t;
    end
    "early_restart": begin
      tst_early_restart t = new(name, vif, seed);
      return t;
    end
    "abandoned_write": begin
      tst_abandoned_write t = new(name, vif, seed);
      return t;
    end
    "unframed_walk": begin
      tst_unframed_walk t = new(name, vif, seed);
      return t;
    end
    "wrong_burst": begin
      tst_wrong_burst t = new(name, vif, seed);
      return t;
    end
    "unknown_rows": begin
      tst_unknown_rows t = new(name, vif, seed);
      return t;
    end
    "overlap_regions": begin
      tst_overlap_regions t = new(name, vif, seed);
      return t;
    end
    "late_attach": begin
      tst_late_attach t = new(name, vif, seed);
      return t;
    end
    "apply_mid_run": begin
      tst_apply_mid_run t = new(name, vif, seed);
      return t;
    end
    "clear_same_cycle": begin
      tst_clear_same_cycle t = new(name, vif, seed);
      return t;
    end
    "random_faults": begin
      tst_random_faults t = new(name, vif, seed);
      return t;
    end
    "rate_latency": begin
      tst_rate_latency t = new(name, vif, seed);
      return t;
    end
    "counter_saturation": begin
      tst_counter_saturation t = new(name, vif, seed);
      return t;
    end
    "address_space_edges": begin
      tst_address_space_edges t = new(name, vif, seed);
      return t;
    end
    default: return null;
  endcase
endfunction
