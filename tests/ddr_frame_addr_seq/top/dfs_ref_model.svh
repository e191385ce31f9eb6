// Reference model of ddr_frame_addr_seq, written from its specification: its
// own region table and per-stream positions (associative arrays keyed by
// stream), the three pipeline stages as the specification's timing table
// states them, and the status. Stepped once per edge with the pins of the
// cycle that edge ends; outputs() is then what the design shows next cycle.

// The bench contract names this class; the file is named for its role.
/* verilator lint_off DECLFILENAME */
// The model's own state is wider than the pins it predicts, and its last
// decision is read by the scoreboard and the tests through a handle.
/* verilator lint_off UNUSEDSIGNAL */
class dfs_ref_model;
  // A transfer as the tap holds it (T) or as the match stage holds it (M).
  typedef struct {
    bit               valid;
    bit               outcome;
    bit [3:0]         reason;
    bit               dir;
    int               bank;
    longint           row;
    bit [1:0]         row_flag;
    longint           col;
    int               code;
    bit [1:0]         burst_flag;
    bit [TB_TS_W-1:0] issue_ts;
    bit [TB_TS_W-1:0] end_ts;
  } txn_t;

  // One stream's configuration as the configuration registers hold it.
  typedef struct {
    bit     enable;
    bit     dir;
    longint base;
    longint frame_len;
    longint region_end;
    int     code;
  } region_t;

  bit attached;  // an edge with rst_n low has been seen
  longint edges;  // the model's own cycle counter: edges since the last reset
  // Configuration registers.
  bit map_reg;
  region_t region[int];
  bit check_now;
  bit active[int];
  bit cfg_err[int];
  bit applied;
  // Pipeline.
  txn_t t_stage;
  txn_t m_stage;
  longint m_addr;
  bit m_placed;
  bit m_burst_known;
  bit m_match[int];
  bit m_dir_mask[int];
  region_t m_region[int];  // the configuration S1 matched against
  // Positions.
  bit known[int];
  longint expect_addr[int];
  longint frames[int];
  bit stream_err[int];
  longint err_addr[int];
  // Status.
  bit pulse[TB_CLASSES];
  bit sticky[TB_CLASSES];
  longint class_count[TB_CLASSES];
  longint txn_count;
  longint claimed_count;
  bit first_valid;
  int first_class;
  int first_stream;
  longint first_addr;
  bit [TB_TS_W-1:0] first_issue_ts;
  bit [TB_TS_W-1:0] first_end_ts;
  // The last edge's decision, and totals over the run.
  dfs_decision_t last;
  longint raised_total[TB_CLASSES];
  string model_errors[$];

  function new();
    attached = 0;
    edges = 0;
    foreach (raised_total[k]) raised_total[k] = 0;
    clear_all();
  endfunction

  static function longint beats(int code);
    return longint'(1) << code;
  endfunction

  static function bit code_ok(int code);
    return code >= 1 && code <= 4;
  endfunction

  // The linear beat address, by arithmetic on the field values rather than by
  // concatenation: one column is one beat.
  static function longint linear(bit map, int bank, longint row, longint col);
    longint cols = longint'(1) << TB_COL_W;
    longint rows = longint'(1) << TB_ROW_W;
    if (map == TB_MAP_RBC) return (row * TB_BANKS + longint'(bank)) * cols + col;
    return (longint'(bank) * rows + row) * cols + col;
  endfunction

  function void clear_all();
    map_reg = 0;
    check_now = 0;
    applied = 0;
    t_stage = '{default: 0};
    m_stage = '{default: 0};
    m_addr = 0;
    m_placed = 0;
    m_burst_known = 0;
    for (int s = 0; s < TB_STREAMS; s++) begin
      region[s] = '{default: 0};
      active[s] = 0;
      cfg_err[s] = 0;
      m_match[s] = 0;
      m_dir_mask[s] = 0;
      m_region[s] = '{default: 0};
      known[s] = 0;
      expect_addr[s] = 0;
      frames[s] = 0;
      stream_err[s] = 0;
      err_addr[s] = 0;
    end
    foreach (pulse[k]) begin
      pulse[k] = 0;
      sticky[k] = 0;
      class_count[k] = 0;
    end
    txn_count = 0;
    claimed_count = 0;
    first_valid = 0;
    first_class = 0;
    first_stream = 0;
    first_addr = 0;
    first_issue_ts = 0;
    first_end_ts = 0;
  endfunction

  static function longint sat_add(longint value, longint inc);
    return (value + inc > TB_CNT_MAX) ? TB_CNT_MAX : value + inc;
  endfunction

  function bit pins_known(dfs_pins_t p);
    return !$isunknown(
        {
          p.valid,
          p.ready,
          p.outcome,
          p.reason,
          p.dir,
          p.bank,
          p.row,
          p.row_flag,
          p.col,
          p.burst_len,
          p.burst_flag,
          p.issue_ts,
          p.end_ts,
          p.cfg_apply,
          p.cfg_map,
          p.cfg_enable,
          p.cfg_dir,
          p.cfg_base,
          p.cfg_frame_len,
          p.cfg_burst_len,
          p.clear_sticky
        }
    );
  endfunction

  // The check of the registered configuration: which of C1 to C5 each
  // enabled stream fails.
  function void check_config(output bit fails[int], output bit which[5]);
    foreach (which[c]) which[c] = 0;
    for (int s = 0; s < TB_STREAMS; s++) begin
      region_t r = region[s];
      bit c1, c2, c3, c4, c5;
      fails[s] = 0;
      if (!r.enable) continue;
      c1 = !code_ok(r.code);
      c2 = r.frame_len == 0;
      c3 = code_ok(r.code) && (r.frame_len % beats(r.code)) != 0;
      c4 = r.base + r.frame_len > TB_ADDR_SPACE;
      c5 = 0;
      for (int t = 0; t < TB_STREAMS; t++) begin
        region_t o = region[t];
        if (t == s || !o.enable) continue;
        if (r.frame_len != 0 && o.frame_len != 0 && r.base < o.region_end && o.base < r.region_end)
          c5 = 1;
      end
      fails[s] = c1 || c2 || c3 || c4 || c5;
      which[0] |= c1;
      which[1] |= c2;
      which[2] |= c3;
      which[3] |= c4;
      which[4] |= c5;
    end
  endfunction

  // One edge. p holds the pins of the cycle the edge ends.
  function void step(dfs_pins_t p);
    bit      raised      [TB_CLASSES];
    int      claimer;
    int      n_claims;
    bit      unplaced;
    bit      drop        [int];
    bit      ev          [int];
    bit      upd;
    longint  new_expect;
    bit      wrap;
    bit      fails       [int];
    bit      which       [         5];
    int      cfg_stream;
    bit      any_judged;
    bit      clear;
    txn_t    next_m;
    longint  next_m_addr;
    bit      next_placed;
    bit      next_bknown;
    bit      next_match  [int];
    bit      next_dmask  [int];
    region_t next_mreg   [int];

    last = '{default: 0};
    last.claim_stream = -1;
    if (p.rst_n !== 1'b1) begin
      if (p.rst_n !== 1'b0)
        model_errors.push_back($sformatf("rst_n unknown at model edge %0d", edges));
      attached = 1;
      edges = 0;
      clear_all();
      return;
    end
    if (!attached) return;
    edges++;
    if (!pins_known(p))
      model_errors.push_back($sformatf("an input is unknown at model edge %0d", edges));
    clear = p.clear_sticky;

    // ---------------------------------------------------------------- S2
    foreach (raised[k]) raised[k] = 0;
    claimer = -1;
    n_claims = 0;
    upd = 0;
    wrap = 0;
    new_expect = 0;
    for (int s = 0; s < TB_STREAMS; s++) begin
      drop[s] = 0;
      ev[s]   = 0;
      if (m_stage.valid && m_match[s] && active[s]) begin
        claimer = s;
        n_claims++;
      end
    end
    if (n_claims > 1)
      model_errors.push_back($sformatf("%0d streams claim one transfer at edge %0d", n_claims, edges
                             ));
    unplaced = m_stage.valid && !m_placed && applied;
    if (unplaced) begin
      raised[TB_C_UNPLACED] = 1;
      for (int s = 0; s < TB_STREAMS; s++) begin
        drop[s] = m_dir_mask[s] && active[s];
        if (drop[s] && known[s]) last.drop_known = 1;
      end
    end
    if (claimer >= 0) begin
      region_t r = m_region[claimer];
      longint  step_beats = m_burst_known ? beats(m_stage.code) : beats(r.code);
      longint  next_addr = m_addr + step_beats;
      longint  cols = longint'(1) << TB_COL_W;
      wrap = next_addr >= r.region_end;
      new_expect = wrap ? r.base : next_addr;
      last.claim_stream = claimer;
      last.col_cross = (m_addr % cols) + step_beats > cols;
      last.map = map_reg;
      if (m_stage.outcome == TB_COMPLETE) begin
        upd = 1;
        if (!known[claimer]) last.anchor = 1;
        else if (m_addr != expect_addr[claimer]) begin
          if (m_addr == r.base) raised[TB_C_SHORT] = 1;
          else raised[TB_C_JUMP] = 1;
        end
        if (!m_burst_known || m_stage.code != r.code) raised[TB_C_BURST] = 1;
      end else begin
        // Abandoned: the position moves only where the transfer filled the
        // expected slot; it never anchors and is never judged for BURST. An
        // abandon with reason UNFRAMED moves it the same way but raises
        // nothing: the producer did not frame its data, so it is no hole.
        bit unframed = m_stage.reason == TB_REASON_UNFRAMED;
        upd = known[claimer] && m_addr == expect_addr[claimer];
        if (unframed) begin
          if (upd) last.unframed_at_expect = 1;
          else last.unframed_elsewhere = 1;
        end else begin
          raised[TB_C_LOST] = 1;
          if (upd) last.lost_at_expect = 1;
          else last.lost_elsewhere = 1;
          if (!known[claimer]) last.abandoned_no_anchor = 1;
          if (upd && wrap) last.wrap_by_abandoned = 1;
        end
      end
      last.wrapped = upd && wrap;
      ev[claimer] = raised[TB_C_JUMP] || raised[TB_C_SHORT] || raised[TB_C_LOST] ||
          raised[TB_C_BURST];
    end

    // ---------------------------------------------------------------- check cycle
    cfg_stream = -1;
    if (check_now) begin
      check_config(fails, which);
      for (int s = TB_STREAMS - 1; s >= 0; s--) if (fails[s]) cfg_stream = s;
      raised[TB_C_CONFIG] = cfg_stream >= 0;
      last.check_cycle = 1;
      last.check_fail = which;
      if (upd) last.restart_overrode = 1;
    end

    // ---------------------------------------------------------------- S1 (into M)
    next_m = t_stage;
    next_m_addr = linear(map_reg, t_stage.bank, t_stage.row, t_stage.col);
    next_placed = t_stage.row_flag == TB_RES_KNOWN;
    next_bknown = (t_stage.burst_flag == TB_RES_KNOWN || t_stage.burst_flag == TB_RES_CONFIG) &&
        code_ok(t_stage.code);
    for (int s = 0; s < TB_STREAMS; s++) begin
      region_t r = region[s];
      next_dmask[s] = r.enable && r.dir == t_stage.dir;
      next_match[s] = next_dmask[s] && next_placed && next_m_addr >= r.base &&
          next_m_addr < r.region_end;
      next_mreg[s] = r;
    end

    // ---------------------------------------------------------------- positions
    for (int s = 0; s < TB_STREAMS; s++) begin
      if (check_now) begin
        known[s] = 0;
        expect_addr[s] = 0;
        frames[s] = 0;
      end else if (claimer == s) begin
        if (upd) begin
          known[s] = 1;
          expect_addr[s] = new_expect;
          if (wrap) frames[s] = sat_add(frames[s], 1);
        end
      end else if (drop[s]) begin
        known[s] = 0;
        expect_addr[s] = 0;
      end
      if (ev[s]) err_addr[s] = m_addr;
      stream_err[s] = (clear ? 0 : stream_err[s]) || ev[s];
    end

    // ---------------------------------------------------------------- status
    any_judged = 0;
    for (int k = 0; k < TB_CLASSES; k++) begin
      pulse[k] = raised[k];
      sticky[k] = (clear ? 0 : sticky[k]) || raised[k];
      class_count[k] = sat_add(clear ? 0 : class_count[k], raised[k] ? 1 : 0);
      if (raised[k]) raised_total[k]++;
      if (k < TB_C_UNPLACED && raised[k]) any_judged = 1;
    end
    txn_count = sat_add(clear ? 0 : txn_count, m_stage.valid ? 1 : 0);
    claimed_count = sat_add(clear ? 0 : claimed_count, claimer >= 0 ? 1 : 0);
    if (clear) begin
      first_valid = 0;
      first_class = 0;
      first_stream = 0;
      first_addr = 0;
      first_issue_ts = 0;
      first_end_ts = 0;
    end
    if (!first_valid && any_judged) begin
      first_valid = 1;
      if (raised[TB_C_CONFIG]) begin
        first_class = TB_C_CONFIG;
        first_stream = cfg_stream;
        first_addr = region[cfg_stream].base;
        first_issue_ts = 0;
        first_end_ts = 0;
      end else begin
        for (int k = TB_C_BURST; k >= TB_C_JUMP; k--) if (raised[k]) first_class = k;
        first_stream = claimer;
        first_addr = m_addr;
        first_issue_ts = m_stage.issue_ts;
        first_end_ts = m_stage.end_ts;
      end
    end
    last.clear_with_event = clear && any_judged;
    last.judged = m_stage.valid;
    last.raised = raised;

    // ---------------------------------------------------------------- configuration
    if (check_now) begin
      for (int s = 0; s < TB_STREAMS; s++) begin
        active[s]  = region[s].enable && !fails[s];
        cfg_err[s] = region[s].enable && fails[s];
      end
      applied = 1;
    end
    check_now = p.cfg_apply;
    if (p.cfg_apply) begin
      map_reg = p.cfg_map;
      for (int s = 0; s < TB_STREAMS; s++) begin
        region[s].enable = p.cfg_enable[s];
        region[s].dir = p.cfg_dir[s];
        region[s].base = longint'(p.cfg_base[s*TB_ADDR_W+:TB_ADDR_W]);
        region[s].frame_len = longint'(p.cfg_frame_len[s*TB_ADDR_W+:TB_ADDR_W]);
        region[s].region_end = region[s].base + region[s].frame_len;
        region[s].code = int'(p.cfg_burst_len[s*3+:3]);
      end
    end

    // ---------------------------------------------------------------- pipeline registers
    m_stage = next_m;
    m_addr = next_m_addr;
    m_placed = next_placed;
    m_burst_known = next_bknown;
    m_match = next_match;
    m_dir_mask = next_dmask;
    m_region = next_mreg;
    t_stage.valid = p.valid && p.ready;
    t_stage.outcome = p.outcome;
    t_stage.reason = p.reason;
    t_stage.dir = p.dir;
    t_stage.bank = int'(p.bank);
    t_stage.row = longint'(p.row);
    t_stage.row_flag = p.row_flag;
    t_stage.col = longint'(p.col);
    t_stage.code = int'(p.burst_len);
    t_stage.burst_flag = p.burst_flag;
    t_stage.issue_ts = p.issue_ts;
    t_stage.end_ts = p.end_ts;
  endfunction

  // What the design shows in the cycle after the last step.
  function dfs_outs_t outputs();
    dfs_outs_t o;
    o = '{default: 0};
    o.cfg_applied = applied;
    for (int s = 0; s < TB_STREAMS; s++) begin
      o.stream_active[s] = active[s];
      o.stream_cfg_err[s] = cfg_err[s];
      o.stream_known[s] = known[s];
      o.stream_expect[s*TB_ADDR_W+:TB_ADDR_W] = TB_ADDR_W'(expect_addr[s]);
      o.stream_frames[s*TB_CNT_W+:TB_CNT_W] = TB_CNT_W'(frames[s]);
      o.stream_err[s] = stream_err[s];
      o.stream_err_addr[s*TB_ADDR_W+:TB_ADDR_W] = TB_ADDR_W'(err_addr[s]);
    end
    for (int k = 0; k < TB_CLASSES; k++) begin
      o.err_pulse[k]   = pulse[k];
      o.err_sticky[k]  = sticky[k];
      o.class_count[k] = TB_CNT_W'(class_count[k]);
    end
    o.txn_count = TB_CNT_W'(txn_count);
    o.claimed_count = TB_CNT_W'(claimed_count);
    o.first_err_valid = first_valid;
    o.first_err_class = 3'(first_class);
    o.first_err_stream = 3'(first_stream);
    o.first_err_addr = TB_ADDR_W'(first_addr);
    o.first_err_issue_ts = first_issue_ts;
    o.first_err_end_ts = first_end_ts;
    return o;
  endfunction
endclass
