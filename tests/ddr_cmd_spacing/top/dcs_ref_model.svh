// Reference model of ddr_cmd_spacing, written from the specification. It keeps
// the cycle number of every witnessed event (per bank in associative arrays,
// globally as plain numbers) and judges each rule by subtracting cycle numbers,
// with its own edge counter; it is stepped once per clock edge.

// Coverage and the tests read the model's event fields through handles, which the
// lint's used-signal analysis does not follow; the model's int fields are wider than the pins.
/* verilator lint_off UNUSEDSIGNAL */

// A violation record as the stream shows it.
typedef struct {
  bit [14:0] rules;
  int        kind;
  int        bank;
  int        spacing;
  longint    ts;
} dcs_rec_t;

// The S2 contents of one command: what it was and what it broke.
typedef struct {
  bit        cmd;
  int        kind;
  int        bank;
  int        ba;
  longint    pin_cycle;
  longint    ts;
  bit [14:0] to_cmd;
  bit [14:0] observed;
  bit [14:0] judged;
  bit [14:0] broken;
  int        spacing[TB_RULES];
  int        low_spacing;
} dcs_s2_t;

class dcs_ref_model;
  // An event the device has forgotten through its reset: older than any figure.
  localparam longint LONG_AGO = -(longint'(1) << 40);
  localparam longint CNT_MAX = (longint'(1) << TB_CNT_W) - 1;

  bit synced;  // a monitor reset edge has been seen
  longint edge_no;  // edges stepped; pin cycle c ends at edge c
  longint last_rst_edge;

  // Configuration registers.
  bit applied;
  bit [14:0] rule_en;
  int unsigned figure[TB_RULES];
  bit [14:0] cfg_err_r;

  // S0: the pins of the previous cycle, decoded in S1 at this edge.
  dcs_in_t s0;

  // History: pin cycle of the last witnessed event; a missing key is "not witnessed".
  longint bank_act[int];
  longint bank_pre[int];
  longint bank_rd[int];
  longint bank_wr[int];
  longint act_hist[$];  // last four ACTIVATEs to any bank, oldest first
  bit ref_seen;
  longint ref_at;
  bit mrw_seen;
  longint mrw_at;
  bit xpr_seen;
  longint xpr_at;  // pin cycle of the release (first cycle high after low)

  dcs_s2_t s2;
  dcs_rec_t fifo[$];

  // Status.
  bit [15:0] pulse;
  bit [15:0] sticky;
  longint count[TB_CLASSES];
  longint cmds;
  bit first_valid;
  int first_class;
  int first_bank;
  int first_spacing;
  longint first_ts;
  int min_sp[TB_RULES];

  // What the last step did, for coverage and the tests.
  bit ev_transfer;
  bit ev_push;
  bit ev_overflow;
  bit ev_full_before;
  bit ev_clear_with_event;
  dcs_s2_t ev_s2;  // the S2 contents the status and FIFO took at this edge
  dcs_s2_t ev_s1;  // the command judged in S1 at this edge
  bit ev_s1_valid;
  bit ev_reset;
  bit ev_dev_reset;

  function new();
    synced = 0;
    edge_no = 0;
    last_rst_edge = 0;
    clear_all();
  endfunction

  // ---------------------------------------------------------------- decode

  // The project's truth table on registered pins; a device reset decodes nothing.
  static function int decode(dcs_in_t pins);
    if (pins.ddr_reset_n !== 1'b1) return K_DESELECT;
    if (pins.cs_n) return K_DESELECT;
    case ({
      pins.ras_n, pins.cas_n, pins.we_n
    })
      3'b111:  return K_NOP;
      3'b011:  return K_ACT;
      3'b101:  return K_RD;
      3'b100:  return K_WR;
      3'b010:  return pins.addr[10] ? K_PREA : K_PRE;
      3'b001:  return K_REF;
      3'b000:  return K_MRW;
      default: return K_RSVD;
    endcase
  endfunction

  // ---------------------------------------------------------------- state

  function void clear_history();
    bank_act.delete();
    bank_pre.delete();
    bank_rd.delete();
    bank_wr.delete();
    act_hist.delete();
    ref_seen = 0;
    mrw_seen = 0;
    xpr_seen = 0;
    ref_at   = 0;
    mrw_at   = 0;
    xpr_at   = 0;
  endfunction

  function dcs_s2_t empty_s2();
    dcs_s2_t e;
    e.cmd = 0;
    e.kind = K_DESELECT;
    e.bank = 0;
    e.ba = 0;
    e.pin_cycle = -1;
    e.ts = 0;
    e.to_cmd = 0;
    e.observed = 0;
    e.judged = 0;
    e.broken = 0;
    foreach (e.spacing[k]) e.spacing[k] = 0;
    e.low_spacing = 0;
    return e;
  endfunction

  function void clear_status();
    sticky = 0;
    foreach (count[k]) count[k] = 0;
    cmds = 0;
    first_valid = 0;
    first_class = 0;
    first_bank = 0;
    first_spacing = 0;
    first_ts = 0;
    foreach (min_sp[k]) min_sp[k] = TB_AGE_MAX;
  endfunction

  function void clear_all();
    applied = 0;
    rule_en = 0;
    foreach (figure[k]) figure[k] = 0;
    cfg_err_r = 0;
    clear_history();
    s2 = empty_s2();
    fifo.delete();
    pulse = 0;
    clear_status();
  endfunction

  // ---------------------------------------------------------------- judging helpers

  function int spacing_of(longint now_cycle, longint event_cycle);
    longint d = now_cycle - event_cycle;
    return d > longint'(TB_AGE_MAX) ? TB_AGE_MAX : int'(d);
  endfunction

  // Latest event of a per-bank table over every bank but `skip` (-1: none skipped).
  function bit latest(const ref longint events[int], input int skip, output longint at,
                      output int bank);
    bit found = 0;
    at   = 0;
    bank = 0;
    foreach (events[b]) begin
      if (b == skip) continue;
      if (!found || events[b] > at) begin
        found = 1;
        at = events[b];
        bank = b;
      end
    end
    return found;
  endfunction

  function bit judged(int rule);
    return applied && rule_en[rule] && figure[rule] != 0;
  endfunction

  // Puts one rule's "from" event into the S1 result.
  function void take(ref dcs_s2_t r, input int rule, input bit seen, input longint at);
    r.to_cmd[rule] = 1;
    if (!seen) return;
    r.observed[rule] = 1;
    r.spacing[rule]  = spacing_of(r.pin_cycle, at);
  endfunction

  // S1: the command of pin cycle `pin` judged against the history.
  function dcs_s2_t judge(dcs_in_t pins, longint pin);
    dcs_s2_t r = empty_s2();
    int      kind = decode(pins);
    int      b = int'(pins.ba);
    longint at, at_rd, at_wr;
    int lb, lb_rd, lb_wr;
    bit seen, seen_rd, seen_wr;
    r.kind = kind;
    r.ba = b;
    r.bank = b;
    r.pin_cycle = pin;
    r.ts = pin - last_rst_edge;
    r.cmd = dcs_is_cmd(kind);
    if (!r.cmd) return r;
    case (kind)
      K_ACT: begin
        take(r, R_RP, bank_pre.exists(b), bank_pre.exists(b) ? bank_pre[b] : 0);
        take(r, R_RC, bank_act.exists(b), bank_act.exists(b) ? bank_act[b] : 0);
        seen = latest(bank_act, b, at, lb);
        take(r, R_RRD, seen, at);
        take(r, R_FAW, act_hist.size() == 4, act_hist.size() == 4 ? act_hist[0] : 0);
      end
      K_RD, K_WR: begin
        take(r, R_RCD, bank_act.exists(b), bank_act.exists(b) ? bank_act[b] : 0);
        seen_rd = latest(bank_rd, -1, at_rd, lb_rd);
        seen_wr = latest(bank_wr, -1, at_wr, lb_wr);
        take(r, R_CCD, seen_rd || seen_wr,
             (seen_rd && (!seen_wr || at_rd > at_wr)) ? at_rd : at_wr);
        if (kind == K_WR) take(r, R_RTW, seen_rd, at_rd);
        else take(r, R_WTR, seen_wr, at_wr);
      end
      K_PRE: begin
        take(r, R_RAS, bank_act.exists(b), bank_act.exists(b) ? bank_act[b] : 0);
        take(r, R_WR, bank_wr.exists(b), bank_wr.exists(b) ? bank_wr[b] : 0);
        take(r, R_RTP, bank_rd.exists(b), bank_rd.exists(b) ? bank_rd[b] : 0);
      end
      K_PREA: begin
        seen = latest(bank_act, -1, at, lb);
        take(r, R_RAS, seen, at);
        seen_wr = latest(bank_wr, -1, at_wr, lb_wr);
        take(r, R_WR, seen_wr, at_wr);
        seen_rd = latest(bank_rd, -1, at_rd, lb_rd);
        take(r, R_RTP, seen_rd, at_rd);
      end
      default: ;
    endcase
    take(r, R_RFC, ref_seen, ref_at);
    if (kind == K_MRW) take(r, R_MRD, mrw_seen, mrw_at);
    else take(r, R_MOD, mrw_seen, mrw_at);
    take(r, R_XPR, xpr_seen, xpr_at);
    for (int k = 0; k < TB_RULES; k++) begin
      r.judged[k] = judged(k);
      r.broken[k] = r.observed[k] && r.judged[k] && r.spacing[k] < int'(figure[k]);
    end
    for (int k = 0; k < TB_RULES; k++)
    if (r.broken[k]) begin
      r.low_spacing = r.spacing[k];
      if (kind == K_PREA) begin
        if (k == R_RAS) void'(latest(bank_act, -1, at, r.bank));
        if (k == R_WR) void'(latest(bank_wr, -1, at, r.bank));
        if (k == R_RTP) void'(latest(bank_rd, -1, at, r.bank));
      end
      break;
    end
    return r;
  endfunction

  // The history after the S1 command of pin cycle `pin`.
  function void record_events(dcs_in_t pins, longint pin);
    int kind = decode(pins);
    int b = int'(pins.ba);
    if (pins.ddr_reset_n !== 1'b1) begin
      // The device forgets everything; the release is the next pin cycle at the earliest.
      for (int i = 0; i < TB_BANKS; i++) begin
        bank_act[i] = LONG_AGO;
        bank_pre[i] = LONG_AGO;
        bank_rd[i]  = LONG_AGO;
        bank_wr[i]  = LONG_AGO;
      end
      act_hist = '{LONG_AGO, LONG_AGO, LONG_AGO, LONG_AGO};
      ref_seen = 1;
      ref_at   = LONG_AGO;
      mrw_seen = 1;
      mrw_at   = LONG_AGO;
      xpr_seen = 1;
      xpr_at   = pin + 1;
      return;
    end
    case (kind)
      K_ACT: begin
        bank_act[b] = pin;
        act_hist.push_back(pin);
        if (act_hist.size() > 4) void'(act_hist.pop_front());
      end
      K_RD: bank_rd[b] = pin;
      K_WR: bank_wr[b] = pin;
      K_PRE: bank_pre[b] = pin;
      K_PREA: for (int i = 0; i < TB_BANKS; i++) bank_pre[i] = pin;
      K_REF: begin
        ref_seen = 1;
        ref_at   = pin;
      end
      K_MRW: begin
        mrw_seen = 1;
        mrw_at   = pin;
      end
      default: ;
    endcase
  endfunction

  // ---------------------------------------------------------------- one edge

  function void step(dcs_in_t in);
    dcs_s2_t next_s2;
    bit [15:0] raised;
    edge_no++;
    ev_transfer = 0;
    ev_push = 0;
    ev_overflow = 0;
    ev_full_before = 0;
    ev_clear_with_event = 0;
    ev_s2 = s2;
    ev_s1_valid = 0;
    ev_reset = 0;
    ev_dev_reset = 0;
    if (in.rst_n !== 1'b1) begin
      clear_all();
      synced = 1;
      last_rst_edge = edge_no;
      ev_reset = 1;
      s0 = in;
      return;
    end
    if (!synced) begin
      s0 = in;
      return;
    end

    // S2: FIFO and status take the S2 registers.
    ev_full_before = fifo.size() == TB_VIOL_DEPTH;
    if (fifo.size() > 0 && in.m_viol_ready === 1'b1) begin
      void'(fifo.pop_front());
      ev_transfer = 1;
    end
    if (s2.broken != 0) begin
      if (fifo.size() < TB_VIOL_DEPTH) begin
        dcs_rec_t rec;
        rec.rules = s2.broken;
        rec.kind = s2.kind;
        rec.bank = s2.bank;
        rec.spacing = s2.low_spacing;
        rec.ts = s2.ts;
        fifo.push_back(rec);
        ev_push = 1;
      end else ev_overflow = 1;
    end
    raised = {ev_overflow, s2.broken};
    pulse  = raised;
    if (in.clear_sticky === 1'b1) begin
      ev_clear_with_event = raised != 0 || s2.observed != 0 || s2.cmd;
      clear_status();
    end
    sticky |= raised;
    for (int k = 0; k < TB_CLASSES; k++) if (raised[k] && count[k] < CNT_MAX) count[k]++;
    if (s2.cmd && cmds < CNT_MAX) cmds++;
    for (int k = 0; k < TB_RULES; k++)
    if (s2.observed[k] && s2.spacing[k] < min_sp[k]) min_sp[k] = s2.spacing[k];
    if (!first_valid && raised != 0) begin
      first_valid = 1;
      for (int k = TB_CLASSES - 1; k >= 0; k--) if (raised[k]) first_class = k;
      first_bank = s2.bank;
      first_spacing = s2.low_spacing;
      first_ts = s2.ts;
    end

    // S1: the command registered at the previous edge (pin cycle edge_no-1).
    if (s0.ddr_reset_n !== 1'b1) ev_dev_reset = 1;
    next_s2 = judge(s0, edge_no - 1);
    record_events(s0, edge_no - 1);
    s2 = next_s2;
    ev_s1 = next_s2;
    ev_s1_valid = 1;

    // Configuration: taken at this edge, used from the next S1 on.
    if (in.cfg_apply === 1'b1) begin
      applied = 1;
      rule_en = in.cfg_rule_en;
      for (int k = 0; k < TB_RULES; k++) begin
        figure[k] = int'(in.cfg_figures[k*TB_FIG_W+:TB_FIG_W]);
        cfg_err_r[k] = rule_en[k] && figure[k] == 0;
      end
    end
    s0 = in;
  endfunction

  // ---------------------------------------------------------------- outputs

  function dcs_out_t outputs();
    dcs_out_t o;
    o.m_viol_valid = fifo.size() > 0;
    o.m_viol_rules = 0;
    o.m_viol_kind = 0;
    o.m_viol_bank = 0;
    o.m_viol_spacing = 0;
    o.m_viol_ts = 0;
    if (fifo.size() > 0) begin
      o.m_viol_rules = fifo[0].rules;
      o.m_viol_kind = 4'(fifo[0].kind);
      o.m_viol_bank = TB_BA_W'(fifo[0].bank);
      o.m_viol_spacing = TB_FIG_W'(fifo[0].spacing);
      o.m_viol_ts = TB_TS_W'(fifo[0].ts);
    end
    o.viol_occupancy = TB_OCC_W'(fifo.size());
    o.err_pulse = pulse;
    o.err_sticky = sticky;
    for (int k = 0; k < TB_CLASSES; k++) o.err_count[k*TB_CNT_W+:TB_CNT_W] = TB_CNT_W'(count[k]);
    o.cmd_count = TB_CNT_W'(cmds);
    o.first_err_valid = first_valid;
    o.first_err_class = 4'(first_class);
    o.first_err_bank = TB_BA_W'(first_bank);
    o.first_err_spacing = TB_FIG_W'(first_spacing);
    o.first_err_ts = TB_TS_W'(first_ts);
    for (int k = 0; k < TB_RULES; k++) o.min_spacing[k*TB_FIG_W+:TB_FIG_W] = TB_FIG_W'(min_sp[k]);
    o.cfg_applied = applied;
    o.cfg_err = cfg_err_r;
    return o;
  endfunction
endclass
/* verilator lint_on UNUSEDSIGNAL */
