// Stimulus: a pin driver and a controller model. The controller keeps a log
// of the commands it issued and, before each one, scans that log against the
// figures it configured, so legal traffic meets every judged rule; knobs break
// rules on purpose. A second log holds only what the design can have seen
// (since its last reset or the last device reset) and gives, per rule, the
// number of commands that must raise the rule's pulse.

// The file is named for its role; tests read the controller's fields through handles.
/* verilator lint_off DECLFILENAME */
/* verilator lint_off UNUSEDSIGNAL */

typedef struct {
  longint cycle;
  int     kind;
  int     bank;
} dcs_log_t;

// Figures as the controller set them.
typedef struct {
  bit          applied;
  bit [14:0]   en;
  int unsigned fig[TB_RULES];
} dcs_cfg_t;

// The design's expected verdict on one command, kept until its pulse is due.
typedef struct {
  longint    cycle;
  bit [14:0] mask;
} dcs_expect_t;

class dcs_ctrl_stim;
  // A logged command older than the largest figure can no longer break a rule.
  localparam longint LOG_SPAN = longint'(TB_AGE_MAX) + 1;

  dcs_vif_t    vif;
  longint      k;  // cycles driven; cycle k is sampled at the edge the model counts as k
  longint      last_rst_k;  // last cycle driven with rst_n low: stamps count from it
  dcs_in_t     cur;

  // One-cycle requests taken by the next driven cycle.
  bit          req_apply;
  bit          req_clear;
  dcs_cfg_t    req_cfg;

  // Back-pressure: ready high with this chance in percent.
  int unsigned ready_pct;
  bit          cfg_noise;  // random values on the configuration pins between applies

  // Controller state.
  dcs_cfg_t    cfg;  // figures in force for the controller's own timing
  dcs_log_t    log_all                                                                   [       $];
  bit          release_known;
  longint      release_at;
  bit          in_dev_reset;
  bit          in_mon_reset;
  bit          bank_open                                                                 [TB_BANKS];

  // What the design can have seen, and the verdicts it must give.
  dcs_cfg_t    vis_cfg;
  dcs_log_t    vis_log                                                                   [       $];
  bit          vis_release_known;
  longint      vis_release_at;
  dcs_expect_t pending                                                                   [       $];
  longint      issued_cmds;
  longint      illegal_cmds;

  function new(dcs_vif_t vif_h);
    vif = vif_h;
    k = 0;
    last_rst_k = 0;
    req_apply = 0;
    req_clear = 0;
    ready_pct = 100;
    cfg_noise = 1;
    cfg = no_cfg();
    vis_cfg = no_cfg();
    req_cfg = no_cfg();
    release_known = 0;
    release_at = 0;
    in_dev_reset = 0;
    in_mon_reset = 1;
    vis_release_known = 0;
    vis_release_at = 0;
    issued_cmds = 0;
    illegal_cmds = 0;
    foreach (bank_open[b]) bank_open[b] = 0;
    cur = idle_pins();
    cur.rst_n = 0;
  endfunction

  static function int unsigned rnd(int unsigned n);
    return n == 0 ? 0 : $urandom_range(n - 1, 0);
  endfunction

  static function dcs_cfg_t no_cfg();
    dcs_cfg_t c;
    c.applied = 0;
    c.en = 0;
    foreach (c.fig[i]) c.fig[i] = 0;
    return c;
  endfunction

  static function dcs_cfg_t make_cfg(bit [14:0] en, dcs_figs_t figs);
    dcs_cfg_t c;
    c.applied = 1;
    c.en = en;
    foreach (c.fig[i]) c.fig[i] = figs[i];
    return c;
  endfunction

  // Every rule enabled; figures drawn in ranges a controller would use.
  static function dcs_cfg_t random_cfg(int zero_pct = 0, int off_pct = 10);
    dcs_cfg_t c;
    c.applied = 1;
    for (int r = 0; r < TB_RULES; r++) begin
      int unsigned lo = 1, hi = 10;
      case (r)
        R_FAW: begin
          lo = 4;
          hi = 24;
        end
        R_RAS, R_RC: begin
          lo = 3;
          hi = 20;
        end
        R_RFC: begin
          lo = 4;
          hi = 30;
        end
        R_XPR: begin
          lo = 2;
          hi = 24;
        end
        default: ;
      endcase
      c.fig[r] = lo + rnd(hi - lo + 1);
      c.en[r]  = rnd(100) >= off_pct;
      if (c.en[r] && rnd(100) < zero_pct) c.fig[r] = 0;
    end
    return c;
  endfunction

  function dcs_in_t idle_pins();
    dcs_in_t p;
    p.rst_n = cur.rst_n;
    p.ddr_reset_n = 1;
    p.cs_n = rnd(2) != 0;
    p.ras_n = 1;
    p.cas_n = 1;
    p.we_n = 1;
    if (p.cs_n) {p.ras_n, p.cas_n, p.we_n} = 3'($urandom);
    p.ba = TB_BA_W'($urandom);
    p.addr = TB_ROW_W'($urandom);
    p.cfg_apply = 0;
    p.cfg_rule_en = 15'($urandom);
    p.cfg_figures = (15 * TB_FIG_W)'({$urandom, $urandom, $urandom, $urandom});
    if (!cfg_noise) begin
      p.cfg_rule_en = cur.cfg_rule_en;
      p.cfg_figures = cur.cfg_figures;
    end
    p.clear_sticky = 0;
    p.m_viol_ready = 1;
    return p;
  endfunction

  static function void encode(ref dcs_in_t p, input int kind, input int bank);
    p.cs_n = 0;
    p.ba   = TB_BA_W'(bank);
    case (kind)
      K_NOP: {p.ras_n, p.cas_n, p.we_n} = 3'b111;
      K_ACT: {p.ras_n, p.cas_n, p.we_n} = 3'b011;
      K_RD: {p.ras_n, p.cas_n, p.we_n} = 3'b101;
      K_WR: {p.ras_n, p.cas_n, p.we_n} = 3'b100;
      K_PRE: begin
        {p.ras_n, p.cas_n, p.we_n} = 3'b010;
        p.addr[10] = 0;
      end
      K_PREA: begin
        {p.ras_n, p.cas_n, p.we_n} = 3'b010;
        p.addr[10] = 1;
      end
      K_REF: {p.ras_n, p.cas_n, p.we_n} = 3'b001;
      K_MRW: {p.ras_n, p.cas_n, p.we_n} = 3'b000;
      K_RSVD: {p.ras_n, p.cas_n, p.we_n} = 3'b110;
      default: p.cs_n = 1;
    endcase
  endfunction

  // ---------------------------------------------------------------- rule scan

  // Rules a command of `kind` to `bank` in cycle `t` breaks, from a command log.
  static function bit [14:0] scan(const ref dcs_log_t log[$], input int kind, input int bank,
                                  input longint t, input dcs_cfg_t c, input bit rel_known,
                                  input longint rel_at);
    bit [14:0] m = 0;
    int acts_in_faw = 0;
    if (!c.applied || !dcs_is_cmd(kind)) return 0;
    foreach (log[i]) begin
      int unsigned d = int'(t - log[i].cycle);
      int ek = log[i].kind;
      bit same = log[i].bank == bank;
      if (kind == K_ACT && ek == K_ACT) begin
        if (d < c.fig[R_FAW]) acts_in_faw++;
        if (same && d < c.fig[R_RC]) m[R_RC] = 1;
        if (!same && d < c.fig[R_RRD]) m[R_RRD] = 1;
      end
      if (kind == K_ACT && ((ek == K_PRE && same) || ek == K_PREA) && d < c.fig[R_RP]) m[R_RP] = 1;
      if ((kind == K_RD || kind == K_WR) && ek == K_ACT && same && d < c.fig[R_RCD]) m[R_RCD] = 1;
      if ((kind == K_RD || kind == K_WR) && (ek == K_RD || ek == K_WR) && d < c.fig[R_CCD])
        m[R_CCD] = 1;
      if (kind == K_WR && ek == K_RD && d < c.fig[R_RTW]) m[R_RTW] = 1;
      if (kind == K_RD && ek == K_WR && d < c.fig[R_WTR]) m[R_WTR] = 1;
      if ((kind == K_PRE && same) || kind == K_PREA) begin
        if (ek == K_ACT && d < c.fig[R_RAS]) m[R_RAS] = 1;
        if (ek == K_WR && d < c.fig[R_WR]) m[R_WR] = 1;
        if (ek == K_RD && d < c.fig[R_RTP]) m[R_RTP] = 1;
      end
      if (ek == K_REF && d < c.fig[R_RFC]) m[R_RFC] = 1;
      if (ek == K_MRW && kind == K_MRW && d < c.fig[R_MRD]) m[R_MRD] = 1;
      if (ek == K_MRW && kind != K_MRW && d < c.fig[R_MOD]) m[R_MOD] = 1;
    end
    if (acts_in_faw >= 4) m[R_FAW] = 1;
    if (rel_known && t - rel_at < longint'(c.fig[R_XPR])) m[R_XPR] = 1;
    // Only enabled rules with a figure are judged.
    for (int r = 0; r < TB_RULES; r++) if (!c.en[r] || c.fig[r] == 0) m[r] = 0;
    return m;
  endfunction

  // Judged with the figures in force in the next driven cycle (an apply counts from its cycle).
  function bit [14:0] breaks(int kind, int bank);
    return scan(log_all, kind, bank, k + 1, req_apply ? req_cfg : cfg, release_known, release_at);
  endfunction

  static function void prune(ref dcs_log_t log[$], input longint t);
    while (log.size() > 0 && t - log[0].cycle > LOG_SPAN) void'(log.pop_front());
  endfunction

  // ---------------------------------------------------------------- driving

  // Time 0: block reset low and quiet pins before the first edge.
  function void init_pins();
    put(cur);
  endfunction

  function void put(dcs_in_t p);
    vif.rst_n = p.rst_n;
    vif.s_ddr_reset_n = p.ddr_reset_n;
    vif.s_ddr_cs_n = p.cs_n;
    vif.s_ddr_ras_n = p.ras_n;
    vif.s_ddr_cas_n = p.cas_n;
    vif.s_ddr_we_n = p.we_n;
    vif.s_ddr_ba = p.ba;
    vif.s_ddr_addr = p.addr;
    vif.cfg_apply = p.cfg_apply;
    vif.cfg_rule_en = p.cfg_rule_en;
    vif.cfg_figures = p.cfg_figures;
    vif.clear_sticky = p.clear_sticky;
    vif.m_viol_ready = p.m_viol_ready;
  endfunction

  // Drives one cycle: the pins in `p` plus pending one-cycle requests.
  task drive(dcs_in_t p);
    int kind;
    @(posedge vif.clk);
    #1;
    k++;
    p.rst_n = !in_mon_reset;
    if (!p.rst_n) last_rst_k = k;
    if (req_apply) begin
      p.cfg_apply   = 1;
      p.cfg_rule_en = req_cfg.en;
      for (int r = 0; r < TB_RULES; r++)
      p.cfg_figures[r*TB_FIG_W+:TB_FIG_W] = TB_FIG_W'(req_cfg.fig[r]);
      cfg = req_cfg;
      req_apply = 0;
    end else if (!cfg_noise) begin
      p.cfg_rule_en = cur.cfg_rule_en;
      p.cfg_figures = cur.cfg_figures;
    end
    if (req_clear) begin
      p.clear_sticky = 1;
      req_clear = 0;
    end
    p.m_viol_ready = rnd(100) < ready_pct;
    cur = p;
    put(p);
    kind = dcs_ref_model::decode(p);
    account(p, kind);
  endtask

  // The controller's and the design's view of the cycle just driven.
  function void account(dcs_in_t p, int kind);
    int b = int'(p.ba);
    // Device timing: the controller knows every command.
    if (!p.ddr_reset_n) begin
      log_all.delete();
      release_known = 1;
      release_at = k + 1;
      foreach (bank_open[i]) bank_open[i] = 0;
    end else if (dcs_is_cmd(kind)) begin
      dcs_log_t e;
      e.cycle = k;
      e.kind  = kind;
      e.bank  = b;
      log_all.push_back(e);
      prune(log_all, k);
      issued_cmds++;
      if (kind == K_ACT) bank_open[b] = 1;
      if (kind == K_PRE) bank_open[b] = 0;
      if (kind == K_PREA) foreach (bank_open[i]) bank_open[i] = 0;
    end
    // The design's view.
    if (!p.rst_n) begin
      vis_log.delete();
      vis_release_known = 0;
      vis_cfg = no_cfg();
      while (pending.size() > 0 && pending[$].cycle >= k - 2) void'(pending.pop_back());
    end else if (p.cfg_apply) vis_cfg = cfg;
    if (!p.ddr_reset_n) begin
      vis_log.delete();
      vis_release_known = 1;
      vis_release_at = k + 1;
    end else if (dcs_is_cmd(kind)) begin
      dcs_log_t    e;
      dcs_expect_t x;
      if (p.rst_n) begin
        x.cycle = k;
        x.mask  = scan(vis_log, kind, b, k, vis_cfg, vis_release_known, vis_release_at);
        if (x.mask != 0) begin
          pending.push_back(x);
          illegal_cmds++;
        end
      end
      e.cycle = k;
      e.kind  = kind;
      e.bank  = b;
      vis_log.push_back(e);
      prune(vis_log, k);
    end
  endfunction

  // Commands of each rule the design must have pulsed by now (all pulses due).
  function void expected_pulses(output longint per_rule[TB_RULES], output longint any);
    foreach (per_rule[r]) per_rule[r] = 0;
    any = 0;
    foreach (pending[i]) begin
      if (pending[i].cycle + 3 > k) continue;
      any++;
      for (int r = 0; r < TB_RULES; r++) if (pending[i].mask[r]) per_rule[r]++;
    end
  endfunction

  // ---------------------------------------------------------------- actions

  task idle(int cycles = 1);
    repeat (cycles) drive(idle_pins());
  endtask

  task cmd(int kind, int bank = 0);
    dcs_in_t p = idle_pins();
    p.addr = TB_ROW_W'($urandom);
    encode(p, kind, bank);
    drive(p);
  endtask

  // A command, then idle cycles so that the next one comes `spacing` later.
  task cmd_then(int kind, int bank, int spacing);
    cmd(kind, bank);
    if (spacing > 1) idle(spacing - 1);
  endtask

  task monitor_reset(int cycles);
    in_mon_reset = 1;
    idle(cycles);
    in_mon_reset = 0;
  endtask

  // Device reset pin low for `cycles`; the pins other than reset are random.
  task device_reset(int cycles);
    repeat (cycles) begin
      dcs_in_t p = idle_pins();
      p.ddr_reset_n = 0;
      p.cs_n = rnd(2) != 0;
      {p.ras_n, p.cas_n, p.we_n} = 3'($urandom);
      drive(p);
    end
  endtask

  function void apply(dcs_cfg_t c);
    req_apply = 1;
    req_cfg   = c;
  endfunction

  function void clear();
    req_clear = 1;
  endfunction

  function void end_mon_reset();
    in_mon_reset = 0;
  endfunction

  function void begin_mon_reset();
    in_mon_reset = 1;
  endfunction

  // ---------------------------------------------------------------- random traffic

  // One cycle of controller traffic: the first legal candidate, or with
  // `inject_pct` percent a candidate that breaks a judged rule.
  task traffic_cycle(int idle_pct, int inject_pct);
    int kinds  [$];
    int banks  [$];
    int order  [$];
    bit inject;
    if (rnd(100) < idle_pct) begin
      idle(1);
      return;
    end
    for (int b = 0; b < TB_BANKS; b++) begin
      if (!bank_open[b]) begin
        kinds.push_back(K_ACT);
        banks.push_back(b);
      end else begin
        kinds.push_back(K_RD);
        banks.push_back(b);
        kinds.push_back(K_WR);
        banks.push_back(b);
        kinds.push_back(K_RD);
        banks.push_back(b);
        kinds.push_back(K_WR);
        banks.push_back(b);
        kinds.push_back(K_PRE);
        banks.push_back(b);
      end
    end
    if (rnd(8) == 0) begin
      kinds.push_back(K_PREA);
      banks.push_back(int'(rnd(TB_BANKS)));
    end
    if (rnd(6) == 0) begin
      kinds.push_back(K_REF);
      banks.push_back(int'(rnd(TB_BANKS)));
    end
    if (rnd(20) == 0) begin
      kinds.push_back(K_MRW);
      banks.push_back(int'(rnd(TB_BANKS)));
    end
    if (rnd(40) == 0) begin
      kinds.push_back(K_RSVD);
      banks.push_back(int'(rnd(TB_BANKS)));
    end
    foreach (kinds[i]) order.push_back(i);
    order.shuffle();
    inject = rnd(100) < inject_pct;
    foreach (order[j]) begin
      int i = order[j];
      bit [14:0] m = breaks(kinds[i], banks[i]);
      if ((inject && m != 0) || (!inject && m == 0)) begin
        cmd(kinds[i], banks[i]);
        return;
      end
    end
    idle(1);
  endtask
endclass
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on DECLFILENAME */
