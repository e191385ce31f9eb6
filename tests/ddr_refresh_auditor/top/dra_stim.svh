// Controller model and pin driver of the top-level bench. The controller keeps
// its own refresh debt, interval timer (with a phase the auditor cannot see)
// and bank state, issues legal traffic under its knobs or injects overdue,
// excess and open-bank refreshes, and records per pin cycle what it knows.

// The knobs and the controller share this file, and their members are reached
// through handles, which the lint's used-signal analysis does not follow.
/* verilator lint_off DECLFILENAME */
/* verilator lint_off UNUSEDSIGNAL */

// The controller's own knowledge after one pin cycle.
typedef struct {
  int                debt;
  bit                sound;     // legal since the auditor last knew the debt
  // Each bound holds the debt of a controller legal on its own side since
  // then, whatever it did on the other ("After a report").
  bit                sound_lo;  // never below the pull-in limit since then
  bit                sound_hi;  // never above the postponement limit since then
  bit [TB_BANKS-1:0] open;
  bit                ref_open;  // a REFRESH with a bank open
} dra_truth_t;

// A setting as on the configuration pins.
typedef struct {
  int mode;
  int interval;
  int postpone;
  int pullin;
} dra_setting_t;

class dra_knobs;
  // Per mille of command cycles.
  int p_ref_wanted = 500;
  int p_act = 150;
  int p_pre = 60;
  int p_pall = 20;
  int p_col = 150;
  int p_other = 60;
  // Per million cycles.
  int ppm_dev_reset = 0;
  int ppm_mon_reset = 0;
  int ppm_mode_change = 0;
  int ppm_same_apply = 0;
  int ppm_bad_apply = 0;
  int ppm_clear = 0;
  int ppm_skip = 0;
  int ppm_pull = 0;
  int ppm_open_ref = 0;
  int ppm_cfg_noise = 0;
  bit change_limits = 0;
  int target_hold = 400;
  int max_interval = 40;
  bit dev_reset_in_mon_reset = 0;
endclass

class dra_ctrl;
  dra_vif_t     vif;
  dra_knobs     knobs;
  longint       k;  // edges passed; the word driven now is on the pins in cycle k + 1
  longint       last_pin;
  dra_in_t      w;
  // The controller's setting and figures of its mode.
  dra_setting_t cur;
  int           T;
  int           P;
  int           I;
  // The controller's true state.
  bit           in_dev_reset;
  bit           in_init;  // released, no REFRESH or ACTIVATE yet: not in service
  longint       service_pin;  // the pin cycle random traffic starts the service in
  int           debt;
  bit           timer_run;
  int           ctimer;  // pin cycles to its next due: 0 = due in this pin cycle
  bit           open                                                                  [TB_BANKS];
  // What the bench knows of the auditor.
  bit           mon_in_reset;
  bit           aud_waiting;  // the auditor waits for the start of service
  bit           hold_mon_reset;  // every word driven with rst_n low
  int           mon_reset_left;
  longint       last_mon_reset_pin;  // the last pin cycle with rst_n low
  bit           tracked;  // the auditor tracks the controller's own setting
  bit           sound_lo;
  bit           sound_hi;
  // A test that knows a bound unknown at its next apply: the apply makes it the
  // new limit, so that side holds from the apply on if the controller is legal.
  bit           apply_anchors_lo;
  bit           apply_anchors_hi;
  // A test's own timer phase at the start of service: pin cycles from the
  // REFRESH or ACTIVATE to the controller's first due (-1: random).
  int           service_due_after;
  int           apply_after;  // -1 none: cycles until the bench applies the setting
  // Random-mode state.
  int           target;
  longint       target_until;
  bit           skip_on;
  int           skip_extra;
  int           skip_hold;
  bit           pull_on;
  int           pull_extra;
  bit           open_ref_on;
  // One-shot controls of the next word.
  bit           next_clear;
  bit           next_apply;
  dra_setting_t next_setting;
  bit           next_follow;
  bit           apply_taken;  // the controller has taken the apply of the next word
  dra_truth_t   truth[longint];
  // Statistics.
  int unsigned  n_cmds                                                                [      10];
  int unsigned  n_dev_resets;
  int unsigned  n_mon_resets;
  int unsigned  n_applies;
  int unsigned  n_bad_applies;
  int unsigned  n_mode_changes;
  int unsigned  n_clears;
  int unsigned  n_skips;
  int unsigned  n_pulls;
  int unsigned  n_open_refs;
  longint       n_illegal_cycles;

  function new(dra_vif_t vif_h, dra_setting_t setting);
    vif = vif_h;
    knobs = new();
    k = 0;
    last_pin = 1;
    cur = setting;
    figures();
    in_dev_reset = 1;
    in_init = 0;
    service_pin = 0;
    aud_waiting = 0;
    debt = 0;
    timer_run = 0;
    ctimer = 0;
    foreach (open[b]) open[b] = 0;
    mon_in_reset = 1;
    hold_mon_reset = 0;
    mon_reset_left = 0;
    last_mon_reset_pin = 1;
    tracked = 0;
    sound_lo = 0;
    sound_hi = 0;
    apply_anchors_lo = 0;
    apply_anchors_hi = 0;
    service_due_after = -1;
    apply_after = -1;
    target = 0;
    target_until = 0;
    skip_on = 0;
    pull_on = 0;
    open_ref_on = 0;
    next_clear = 0;
    next_apply = 0;
    next_follow = 0;
    apply_taken = 0;
    foreach (n_cmds[i]) n_cmds[i] = 0;
    n_dev_resets = 0;
    n_mon_resets = 0;
    n_applies = 0;
    n_bad_applies = 0;
    n_mode_changes = 0;
    n_clears = 0;
    n_skips = 0;
    n_pulls = 0;
    n_open_refs = 0;
    n_illegal_cycles = 0;
    // Pin cycle 1: block and device in reset, a valid setting on the pins.
    w = '{default: 0};
    w.rst_n = 0;
    w.reset_n = 0;
    w.cs_n = 1;
    w.ras_n = 1;
    w.cas_n = 1;
    w.we_n = 1;
    set_cfg_pins(cur);
    put();
    truth[1] = snapshot(0);
  endfunction

  // ------------------------------------------------------------ helpers

  static function int unsigned rnd(int unsigned n);
    if (n <= 1) return 0;
    return $urandom_range(n - 1, 0);
  endfunction

  static function bit chance(int per_mille);
    if (per_mille <= 0) return 0;
    return $urandom_range(999, 0) < per_mille;
  endfunction

  static function bit chance_ppm(int ppm);
    if (ppm <= 0) return 0;
    return $urandom_range(999999, 0) < ppm;
  endfunction

  static function int shift_of(int mode);
    return mode == 3 ? 0 : mode;
  endfunction

  static function bit setting_valid(dra_setting_t s);
    return s.mode <= 2 && s.postpone <= 8 && s.pullin <= 8 &&
        (s.interval >> shift_of(s.mode)) >= 1 && (s.interval & ((1 << shift_of(s.mode)) - 1)) == 0;
  endfunction

  static function dra_setting_t setting(int mode, int interval, int postpone, int pullin);
    dra_setting_t s;
    s.mode = mode;
    s.interval = interval;
    s.postpone = postpone;
    s.pullin = pullin;
    return s;
  endfunction

  static function bit same_setting(dra_setting_t a, dra_setting_t b);
    return a.mode == b.mode && a.interval == b.interval && a.postpone == b.postpone &&
        a.pullin == b.pullin;
  endfunction

  function void figures();
    T = cur.interval >> shift_of(cur.mode);
    P = cur.postpone << shift_of(cur.mode);
    I = cur.pullin << shift_of(cur.mode);
  endfunction

  function void set_cfg_pins(dra_setting_t s);
    w.cfg_interval = TB_INTERVAL_W'(s.interval);
    w.cfg_fgr_mode = 2'(s.mode);
    w.cfg_postpone_limit = 4'(s.postpone);
    w.cfg_pullin_limit = 4'(s.pullin);
  endfunction

  function bit any_open();
    foreach (open[b]) if (open[b]) return 1;
    return 0;
  endfunction

  function int an_open_bank();
    int banks[$];
    foreach (open[b]) if (open[b]) banks.push_back(b);
    if (banks.size() == 0) return -1;
    return banks[rnd(banks.size())];
  endfunction

  function int a_closed_bank();
    int banks[$];
    foreach (open[b]) if (!open[b]) banks.push_back(b);
    if (banks.size() == 0) return -1;
    return banks[rnd(banks.size())];
  endfunction

  function dra_truth_t snapshot(bit ref_open);
    dra_truth_t t;
    t.debt     = debt;
    t.sound    = sound_lo && sound_hi;
    t.sound_lo = sound_lo;
    t.sound_hi = sound_hi;
    foreach (open[b]) t.open[b] = open[b];
    t.ref_open = ref_open;
    return t;
  endfunction

  // Blocking writes one time unit after the edge: the design and the
  // scoreboard sample the previous word at the edge itself.
  function void put();
    vif.rst_n = w.rst_n;
    vif.s_ddr_reset_n = w.reset_n;
    vif.s_ddr_cs_n = w.cs_n;
    vif.s_ddr_ras_n = w.ras_n;
    vif.s_ddr_cas_n = w.cas_n;
    vif.s_ddr_we_n = w.we_n;
    vif.s_ddr_ba = w.ba;
    vif.s_ddr_addr = w.addr;
    vif.cfg_apply = w.cfg_apply;
    vif.cfg_interval = w.cfg_interval;
    vif.cfg_fgr_mode = w.cfg_fgr_mode;
    vif.cfg_postpone_limit = w.cfg_postpone_limit;
    vif.cfg_pullin_limit = w.cfg_pullin_limit;
    vif.clear_sticky = w.clear_sticky;
  endfunction

  // The command pins of one kind; fields the kind does not use are random.
  function void encode(int kind, int bank);
    logic [2:0] strobes;
    logic [TB_BA_W-1:0] ba;
    logic [TB_ROW_W-1:0] addr;
    ba   = TB_BA_W'($urandom);
    addr = TB_ROW_W'($urandom);
    case (kind)
      RM_K_DESELECT: strobes = 3'($urandom);
      RM_K_NOP: strobes = 3'b111;
      RM_K_ACTIVATE: begin
        strobes = 3'b011;
        ba = TB_BA_W'(bank);
      end
      RM_K_READ: strobes = 3'b101;
      RM_K_WRITE: strobes = 3'b100;
      RM_K_PRECHARGE: begin
        strobes = 3'b010;
        ba = TB_BA_W'(bank);
        addr[10] = 1'b0;
      end
      RM_K_PRECHARGE_ALL: begin
        strobes  = 3'b010;
        addr[10] = 1'b1;
      end
      RM_K_REFRESH: strobes = 3'b001;
      RM_K_MODE_WRITE: strobes = 3'b000;
      default: strobes = 3'b110;
    endcase
    w.cs_n = kind == RM_K_DESELECT;
    w.ras_n = strobes[2];
    w.cas_n = strobes[1];
    w.we_n = strobes[0];
    w.ba = ba;
    w.addr = addr;
  endfunction

  // ------------------------------------------------------------ the cycle

  // Drives one pin cycle: the command (or a device reset), any apply or clear
  // the test armed, with the monitor reset as held; updates the controller.
  task drive(int kind, int bank = 0, bit dev_rst = 0, bit mon_rst = 0);
    bit ref_open;
    @(posedge vif.clk);
    #1;
    k++;
    last_pin = k + 1;
    ref_open = 0;
    mon_rst  = mon_rst || hold_mon_reset;
    w.rst_n  = !mon_rst;
    if (mon_rst) begin
      last_mon_reset_pin = last_pin;
      aud_waiting = 0;
      if (!mon_in_reset) n_mon_resets++;
      mon_in_reset = 1;
      tracked = 0;
      sound_lo = 0;
      sound_hi = 0;
    end else mon_in_reset = 0;
    if (!next_apply && !apply_taken && chance_ppm(knobs.ppm_cfg_noise))
      // Quasi-static pins: only the values at an apply edge count.
      set_cfg_pins(
      setting(int'(rnd(4)), int'($urandom), int'(rnd(16)), int'(rnd(16))));
    w.cfg_apply = next_apply || apply_taken;
    w.clear_sticky = next_clear;
    if (next_clear) n_clears++;
    if (next_apply) begin
      set_cfg_pins(next_setting);
      take_apply(next_setting, next_follow, mon_rst, last_pin);
    end
    next_apply  = 0;
    next_clear  = 0;
    apply_taken = 0;
    // The controller in this pin cycle.
    if (dev_rst) begin
      if (!in_dev_reset) n_dev_resets++;
      in_dev_reset = 1;
      in_init = 0;
      if (!mon_rst) aud_waiting = 1;
      debt = 0;
      timer_run = 0;
      foreach (open[b]) open[b] = 0;
      if (tracked) begin
        sound_lo = 1;
        sound_hi = 1;
      end
      w.reset_n = 0;
      encode(int'(rnd(10)), int'(rnd(TB_BANKS)));
    end else begin
      bit due;
      if (in_dev_reset) release_device(last_pin);
      if (in_init && (kind == RM_K_REFRESH || kind == RM_K_ACTIVATE)) begin_service();
      if (!mon_rst && (kind == RM_K_REFRESH || kind == RM_K_ACTIVATE)) aud_waiting = 0;
      due = timer_run && ctimer == 0;
      if (timer_run) ctimer = due ? T - 1 : ctimer - 1;
      if (due) debt++;
      w.reset_n = 1;
      encode(kind, bank);
      n_cmds[kind]++;
      case (kind)
        RM_K_REFRESH: begin
          ref_open = any_open();
          debt--;
        end
        RM_K_ACTIVATE: open[bank] = 1;
        RM_K_PRECHARGE: open[bank] = 0;
        RM_K_PRECHARGE_ALL: foreach (open[b]) open[b] = 0;
        default: ;
      endcase
    end
    if (debt > P || debt < -I) begin
      if ($test$plusargs("ctrl_trace") && n_illegal_cycles < 20)
        $display(
            "[%0d] controller illegal: debt %0d P %0d I %0d T %0d kind %0d mode %0d",
            last_pin,
            debt,
            P,
            I,
            T,
            kind,
            cur.mode
        );
      if (debt > P) sound_hi = 0;
      if (debt < -I) sound_lo = 0;
      n_illegal_cycles++;
    end
    truth[last_pin] = snapshot(ref_open);
    if (truth.exists(last_pin - 64)) truth.delete(last_pin - 64);
    put();
  endtask

  // The device leaves reset in the next pin cycle driven: the controller's
  // timer starts there, with a phase of its own.
  // The device leaves reset: the controller initialises it for a while (no
  // REFRESH, no ACTIVATE) and owes nothing until its service starts.
  function void release_device(longint pin);
    int long_wait = (P + I + 3) * T + int'(rnd(T));
    in_dev_reset = 0;
    in_init = 1;
    timer_run = 0;
    service_pin = pin + (rnd(8) == 0 ? longint'(long_wait) : longint'(rnd(3 * T + 1)));
  endfunction

  // The first REFRESH or ACTIVATE after a release: the controller's timer
  // started at most one interval before it, so it owes 0 or 1 refreshes here.
  function void begin_service();
    in_init   = 0;
    timer_run = 1;
    if (service_due_after >= 0) begin
      // The test's phase: owes nothing yet, due that many pin cycles on.
      ctimer = service_due_after;
      service_due_after = -1;
    end else if (P >= 1 && T >= 2 && rnd(2) == 0) begin
      // Its timer ticked during the initialisation; the next tick within an interval.
      debt++;
      ctimer = 1 + int'(rnd(T - 1));
    end else ctimer = int'(rnd(T + 1));
  endfunction

  // An apply in this pin cycle: the auditor takes the setting at the edge
  // that ends it; the controller, when it follows, runs the new setting
  // from this pin cycle on, its debt expressed in the new mode.
  function void take_apply(dra_setting_t s, bit follow, bit mon_rst, longint pin);
    if (mon_rst) return;
    n_applies++;
    // The outputs of the cycle before show the bounds rescaled at this apply,
    // in the units of the new setting: no claim for it.
    if (truth.exists(pin - 1)) begin
      truth[pin-1].sound = 0;
      truth[pin-1].sound_lo = 0;
      truth[pin-1].sound_hi = 0;
    end
    if (!setting_valid(s)) begin
      n_bad_applies++;
      tracked = 0;
      sound_lo = 0;
      sound_hi = 0;
      apply_anchors_lo = 0;
      apply_anchors_hi = 0;
      return;
    end
    if ($test$plusargs("ctrl_trace"))
      $display(
          "[%0d] apply mode %0d interval %0d limits %0d/%0d follow %0b, debt %0d",
          pin,
          s.mode,
          s.interval,
          s.postpone,
          s.pullin,
          follow,
          debt
      );
    if (follow) begin
      int old_shift = shift_of(cur.mode);
      int new_shift = shift_of(s.mode);
      bit retime = s.mode != cur.mode || s.interval != cur.interval;
      if (s.mode != cur.mode) n_mode_changes++;
      if (new_shift >= old_shift) debt = debt * (1 << (new_shift - old_shift));
      else if (rnd(2) == 0) debt = dra_ref_model::floor_div(debt, 1 << (old_shift - new_shift));
      else debt = dra_ref_model::ceil_div(debt, 1 << (old_shift - new_shift));
      cur = s;
      figures();
      if (retime && timer_run) ctimer = int'(rnd(T));
    end
    if (follow || same_setting(s, cur)) begin
      // A controller not yet in service is judged only while the auditor
      // waits too.
      bit in_step = !in_init || aud_waiting;
      bit legal_lo = debt >= -I && in_step;
      bit legal_hi = debt <= P && in_step;
      // A bound rescaled from the one before holds only if that one did; an
      // unknown bound becomes the new limit, which holds for a legal debt.
      sound_lo = tracked && !apply_anchors_lo ? (sound_lo && legal_lo) : legal_lo;
      sound_hi = tracked && !apply_anchors_hi ? (sound_hi && legal_hi) : legal_hi;
      tracked  = 1;
    end else begin
      tracked  = 0;
      sound_lo = 0;
      sound_hi = 0;
    end
    apply_anchors_lo = 0;
    apply_anchors_hi = 0;
  endfunction

  // ------------------------------------------------------------ directed steps

  task idle(int cycles = 1);
    repeat (cycles) drive(RM_K_NOP);
  endtask

  task cmd(int kind, int bank = 0);
    drive(kind, bank);
  endtask

  task refresh();
    drive(RM_K_REFRESH);
  endtask

  task act(int bank);
    drive(RM_K_ACTIVATE, bank);
  endtask

  task pre(int bank);
    drive(RM_K_PRECHARGE, bank);
  endtask

  task pall();
    drive(RM_K_PRECHARGE_ALL);
  endtask

  task dev_reset(int cycles);
    repeat (cycles) drive(RM_K_DESELECT, 0, 1);
  endtask

  task mon_reset(int cycles);
    repeat (cycles) drive(RM_K_NOP, 0, 0, 1);
  endtask

  // Arms an apply for the next pin cycle driven.
  function void arm_apply(dra_setting_t s, bit follow = 1);
    next_apply   = 1;
    next_setting = s;
    next_follow  = follow;
  endfunction

  function void arm_clear();
    next_clear = 1;
  endfunction

  task apply(dra_setting_t s, bit follow = 1);
    arm_apply(s, follow);
    idle(1);
  endtask

  // Due in the pin cycle about to be driven, as the controller counts.
  function bit due_now();
    return timer_run && !in_dev_reset && ctimer == 0;
  endfunction

  function bit due_next();
    if (!timer_run || in_dev_reset) return 0;
    return ctimer == 0 ? T == 1 : ctimer == 1;
  endfunction

  // ------------------------------------------------------------ random traffic

  function dra_setting_t random_setting(bit keep_limits);
    dra_setting_t s;
    int           pick;
    s.mode = int'(rnd(3));
    pick   = int'(rnd(10));
    if (pick < 7) s.interval = 1 + int'(rnd(knobs.max_interval));
    else if (pick < 9) s.interval = 1 + int'(rnd(4 * knobs.max_interval));
    else s.interval = 1 + int'(rnd(8));
    // In 2x and 4x the interval divides by the factor.
    s.interval = (s.interval >> s.mode) << s.mode;
    if (s.interval < (1 << s.mode)) s.interval = 1 << s.mode;
    s.postpone = keep_limits ? cur.postpone : int'(rnd(9));
    s.pullin   = keep_limits ? cur.pullin : int'(rnd(9));
    return s;
  endfunction

  // A setting the auditor cannot judge, for one of the four reasons.
  function dra_setting_t bad_setting();
    dra_setting_t s = cur;
    int unsigned  reason = rnd(6);
    case (reason)
      0: s.mode = 3;
      1: s.postpone = 9 + int'(rnd(7));
      2: s.pullin = 9 + int'(rnd(7));
      3: s.interval = 0;
      4: begin
        // A remainder of the interval by the factor.
        s.mode = 1 + int'(rnd(2));
        s.interval = 4 * (1 + int'(rnd(20))) + 1 + int'(rnd((1 << s.mode) - 1));
      end
      default: begin
        s.mode = 1 + int'(rnd(2));
        s.interval = int'(rnd(1 << s.mode));
      end
    endcase
    return s;
  endfunction

  // Limits for a mode change of a legal controller: its debt stays legal.
  function dra_setting_t legal_change();
    dra_setting_t s;
    for (int tries = 0; tries < 20; tries++) begin
      int d;
      int ns;
      s  = random_setting(!knobs.change_limits);
      ns = shift_of(s.mode) - shift_of(cur.mode);
      d  = ns >= 0 ? debt * (1 << ns) : debt / (1 << -ns);
      if (d <= (s.postpone << s.mode) - 1 && d >= -(s.pullin << s.mode) + 1) return s;
    end
    s = cur;
    return s;
  endfunction

  // One cycle of random traffic under the knobs.
  task step_random();
    bit due;
    bit due_n;
    int d;
    bit must;
    bit prep;
    bit closed;
    bit can_ref;
    bit want;
    // A block reset does not stop the controller: its traffic goes on.
    if (mon_reset_left > 0) begin
      mon_reset_left--;
      hold_mon_reset = mon_reset_left > 0;
      if (mon_reset_left == 0) apply_after = int'(rnd(60));
    end else if (!hold_mon_reset && !in_dev_reset && !in_init && chance_ppm(
            knobs.ppm_mon_reset
        )) begin
      mon_reset_left = 1 + int'(rnd(5));
      hold_mon_reset = 1;
    end
    if ((!hold_mon_reset || knobs.dev_reset_in_mon_reset) && chance_ppm(knobs.ppm_dev_reset)) begin
      dev_reset(1 + int'(rnd(6)));
      return;
    end
    if (apply_after == 0) begin
      arm_apply(cur);
      apply_after = -1;
    end else if (apply_after > 0) apply_after--;
    else if (tracked && chance_ppm(knobs.ppm_mode_change)) arm_apply(legal_change());
    else if (tracked && chance_ppm(knobs.ppm_same_apply)) arm_apply(cur);
    else if (chance_ppm(knobs.ppm_bad_apply)) begin
      arm_apply(bad_setting(), 0);
      apply_after = 1 + int'(rnd(60));
    end
    if (chance_ppm(knobs.ppm_clear)) arm_clear();
    if (next_apply && next_follow) begin
      // The controller runs the new setting from this pin cycle: decide with it.
      dra_setting_t s = next_setting;
      next_apply = 0;
      set_cfg_pins(s);
      take_apply(s, 1, hold_mon_reset, last_pin + 1);
      apply_taken = 1;
    end
    if (!skip_on && !pull_on && chance_ppm(knobs.ppm_skip)) begin
      skip_on = 1;
      skip_extra = 1 + int'(rnd(3));
      skip_hold = int'(rnd(2 * T + 2));
      n_skips++;
    end
    if (!skip_on && !pull_on && chance_ppm(knobs.ppm_pull)) begin
      pull_on = 1;
      pull_extra = 1 + int'(rnd(3));
      n_pulls++;
    end
    if (!open_ref_on && chance_ppm(knobs.ppm_open_ref)) begin
      open_ref_on = 1;
      n_open_refs++;
    end
    if (k + 1 >= target_until) begin
      target = -I + int'(rnd(P + I + 1));
      target_until = k + 2 + longint'(rnd(knobs.target_hold));
    end
    if (in_dev_reset) release_device(last_pin + 1);
    if (in_init) begin
      if (last_pin + 1 < service_pin) begin
        random_init();
        return;
      end
      // A timer phase that lets the controller start legally: a REFRESH
      // within the pull-in limit, or an ACTIVATE with no REFRESH due next.
      begin
        int saved = debt;
        bit ref_ok;
        bit act_ok;
        for (int tries = 0; tries < 20; tries++) begin
          debt = saved;
          begin_service();
          d = debt + int'(due_now());
          ref_ok = d - 1 >= -I;
          act_ok = d <= P && d + int'(due_next()) <= P;
          if (ref_ok || act_ok) break;
        end
        if (!act_ok || (ref_ok && chance(500))) drive(RM_K_REFRESH);
        else drive(RM_K_ACTIVATE, a_closed_bank());
      end
      return;
    end
    due = due_now();
    due_n = due_next();
    d = debt + int'(due);
    must = d > P;
    prep = d + int'(due_n) > P;
    closed = !any_open();
    can_ref = closed && d - 1 >= -I;
    want = d > target && chance(knobs.p_ref_wanted);
    if (skip_on) begin
      if (d >= P + skip_extra) begin
        if (skip_hold == 0) skip_on = 0;
        else skip_hold--;
      end
      random_no_refresh(1);
      return;
    end
    if (pull_on) begin
      if (!closed) random_close();
      else begin
        if (d - 1 <= -I - pull_extra) pull_on = 0;
        drive(RM_K_REFRESH);
      end
      return;
    end
    if (open_ref_on) begin
      if (closed) drive(RM_K_ACTIVATE, a_closed_bank());
      else begin
        open_ref_on = 0;
        drive(RM_K_REFRESH);
      end
      return;
    end
    if ((must || want) && can_ref) drive(RM_K_REFRESH);
    else if ((must || prep) && !closed) drive(RM_K_PRECHARGE_ALL);
    else if (want && !closed) random_close();
    else random_no_refresh(must || prep || want);
  endtask

  task random_close();
    int b = an_open_bank();
    if (chance(500)) drive(RM_K_PRECHARGE_ALL);
    else drive(RM_K_PRECHARGE, b);
  endtask

  // Any command but REFRESH; no ACTIVATE while a REFRESH may be needed soon.
  task random_no_refresh(bit no_activate);
    int pick = int'(rnd(knobs.p_act + knobs.p_pre + knobs.p_pall + knobs.p_col + knobs.p_other));
    int b;
    if (pick < knobs.p_act) begin
      b = a_closed_bank();
      if (!no_activate && b >= 0) drive(RM_K_ACTIVATE, b);
      else drive(RM_K_NOP);
      return;
    end
    pick -= knobs.p_act;
    if (pick < knobs.p_pre) begin
      b = an_open_bank();
      drive(RM_K_PRECHARGE, b >= 0 ? b : int'(rnd(TB_BANKS)));
      return;
    end
    pick -= knobs.p_pre;
    if (pick < knobs.p_pall) begin
      drive(RM_K_PRECHARGE_ALL);
      return;
    end
    pick -= knobs.p_pall;
    if (pick < knobs.p_col) begin
      drive(chance(500) ? RM_K_READ : RM_K_WRITE);
      return;
    end
    random_other();
  endtask

  // Initialisation of the device: no REFRESH, no ACTIVATE.
  task random_init();
    int kinds[6] = '{
        RM_K_DESELECT,
        RM_K_NOP,
        RM_K_MODE_WRITE,
        RM_K_PRECHARGE_ALL,
        RM_K_PRECHARGE,
        RM_K_NOP
    };
    int kind = kinds[rnd(6)];
    drive(kind, int'(rnd(TB_BANKS)));
  endtask

  task random_other();
    int kinds[5] = '{RM_K_DESELECT, RM_K_NOP, RM_K_MODE_WRITE, RM_K_RESERVED, RM_K_NOP};
    drive(kinds[rnd(5)]);
  endtask

  task run_random(int cycles);
    repeat (cycles) step_random();
  endtask
endclass

/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on DECLFILENAME */
