// Scoreboard of the top-level bench: in the middle of every cycle it compares
// every output of the design with the model's prediction (!==, and an unknown
// bit is a mismatch), then steps the model with that cycle's pins. Counts the
// checks per output group and keeps each cycle's pins and outputs for tests.

// The bench contract names this class; the file is named for its role.
/* verilator lint_off DECLFILENAME */
// Group indices are ints used as small array indices.
/* verilator lint_off UNUSEDSIGNAL */
class dfs_scoreboard;
  localparam int MAX_PRINTED = 20;
  localparam int GROUPS = 7;
  localparam int G_CONFIG = 0;
  localparam int G_POSITION = 1;
  localparam int G_STREAM_ERR = 2;
  localparam int G_PULSE = 3;
  localparam int G_STICKY = 4;
  localparam int G_COUNTERS = 5;
  localparam int G_FIRST = 6;

  dfs_vif_t vif;
  dfs_ref_model model;
  dfs_coverage cov;
  longint cycle;  // the cycle being sampled
  longint n_checks[GROUPS];
  longint n_nonzero[GROUPS];  // checks where the expected value was not 0
  longint n_mismatch[GROUPS];
  longint n_unknown;
  int unsigned n_printed;
  // Per cycle: the pins, the outputs, the model's decision at the edge ending it.
  dfs_pins_t pins_at[longint];
  dfs_outs_t outs_at[longint];
  dfs_decision_t decision_at[longint];
  bit compared_at[longint];
  string group_name[GROUPS];

  function new(dfs_vif_t vif_h);
    vif = vif_h;
    model = new();
    cov = new();
    cycle = 0;
    n_unknown = 0;
    n_printed = 0;
    foreach (n_checks[g]) begin
      n_checks[g]   = 0;
      n_nonzero[g]  = 0;
      n_mismatch[g] = 0;
    end
    group_name = '{
        "configuration",
        "positions",
        "stream errors",
        "pulses",
        "sticky flags",
        "counters",
        "first error"
    };
  endfunction

  function dfs_pins_t sample_pins();
    dfs_pins_t p;
    p.rst_n = vif.rst_n;
    p.valid = vif.s_txn_valid;
    p.ready = vif.s_txn_ready;
    p.outcome = vif.s_txn_outcome;
    p.reason = vif.s_txn_reason;
    p.dir = vif.s_txn_dir;
    p.bank = vif.s_txn_bank;
    p.row = vif.s_txn_row;
    p.row_flag = vif.s_txn_row_flag;
    p.col = vif.s_txn_col;
    p.burst_len = vif.s_txn_burst_len;
    p.burst_flag = vif.s_txn_burst_flag;
    p.issue_ts = vif.s_txn_issue_ts;
    p.end_ts = vif.s_txn_end_ts;
    p.cfg_apply = vif.cfg_apply;
    p.cfg_map = vif.cfg_map;
    p.cfg_enable = vif.cfg_enable;
    p.cfg_dir = vif.cfg_dir;
    p.cfg_base = vif.cfg_base;
    p.cfg_frame_len = vif.cfg_frame_len;
    p.cfg_burst_len = vif.cfg_burst_len;
    p.clear_sticky = vif.clear_sticky;
    return p;
  endfunction

  function dfs_outs_t sample_outs();
    dfs_outs_t o;
    o.cfg_applied = vif.cfg_applied;
    o.stream_active = vif.stream_active;
    o.stream_cfg_err = vif.stream_cfg_err;
    o.stream_known = vif.stream_known;
    o.stream_expect = vif.stream_expect;
    o.stream_frames = vif.stream_frames;
    o.stream_err = vif.stream_err;
    o.stream_err_addr = vif.stream_err_addr;
    o.err_pulse = vif.err_pulse;
    o.err_sticky = vif.err_sticky;
    o.class_count[TB_C_CONFIG] = vif.config_count;
    o.class_count[TB_C_JUMP] = vif.jump_count;
    o.class_count[TB_C_SHORT] = vif.short_frame_count;
    o.class_count[TB_C_LOST] = vif.lost_count;
    o.class_count[TB_C_BURST] = vif.burst_count;
    o.class_count[TB_C_UNPLACED] = vif.unplaced_count;
    o.txn_count = vif.txn_count;
    o.claimed_count = vif.claimed_count;
    o.first_err_valid = vif.first_err_valid;
    o.first_err_class = vif.first_err_class;
    o.first_err_stream = vif.first_err_stream;
    o.first_err_addr = vif.first_err_addr;
    o.first_err_issue_ts = vif.first_err_issue_ts;
    o.first_err_end_ts = vif.first_err_end_ts;
    return o;
  endfunction

  // One output compared; 64 bits hold the widest single field, the
  // per-stream buses are compared stream by stream.
  function void check(int group, string what, logic [127:0] got, logic [127:0] exp);
    n_checks[group]++;
    if (exp !== 0) n_nonzero[group]++;
    if ($isunknown(got)) n_unknown++;
    if (got !== exp || $isunknown(got)) begin
      n_mismatch[group]++;
      if (n_printed < MAX_PRINTED) begin
        n_printed++;
        $display("[%0d] MISMATCH %s: design 0x%0h, model 0x%0h", cycle, what, got, exp);
      end
    end
  endfunction

  function void compare(dfs_outs_t got, dfs_outs_t exp);
    check(G_CONFIG, "cfg_applied", 128'(got.cfg_applied), 128'(exp.cfg_applied));
    check(G_CONFIG, "stream_active", 128'(got.stream_active), 128'(exp.stream_active));
    check(G_CONFIG, "stream_cfg_err", 128'(got.stream_cfg_err), 128'(exp.stream_cfg_err));
    check(G_POSITION, "stream_known", 128'(got.stream_known), 128'(exp.stream_known));
    for (int s = 0; s < TB_STREAMS; s++) begin
      check(G_POSITION, $sformatf("stream_expect[%0d]", s),
            128'(got.stream_expect[s*TB_ADDR_W+:TB_ADDR_W]),
            128'(exp.stream_expect[s*TB_ADDR_W+:TB_ADDR_W]));
      check(G_POSITION, $sformatf("stream_frames[%0d]", s),
            128'(got.stream_frames[s*TB_CNT_W+:TB_CNT_W]),
            128'(exp.stream_frames[s*TB_CNT_W+:TB_CNT_W]));
      check(G_STREAM_ERR, $sformatf("stream_err_addr[%0d]", s),
            128'(got.stream_err_addr[s*TB_ADDR_W+:TB_ADDR_W]),
            128'(exp.stream_err_addr[s*TB_ADDR_W+:TB_ADDR_W]));
    end
    check(G_STREAM_ERR, "stream_err", 128'(got.stream_err), 128'(exp.stream_err));
    check(G_PULSE, "err_pulse", 128'(got.err_pulse), 128'(exp.err_pulse));
    check(G_STICKY, "err_sticky", 128'(got.err_sticky), 128'(exp.err_sticky));
    for (int k = 0; k < TB_CLASSES; k++)
    check(G_COUNTERS, $sformatf("class %0d counter", k), 128'(got.class_count[k]),
          128'(exp.class_count[k]));
    check(G_COUNTERS, "txn_count", 128'(got.txn_count), 128'(exp.txn_count));
    check(G_COUNTERS, "claimed_count", 128'(got.claimed_count), 128'(exp.claimed_count));
    check(G_FIRST, "first_err_valid", 128'(got.first_err_valid), 128'(exp.first_err_valid));
    check(G_FIRST, "first_err_class", 128'(got.first_err_class), 128'(exp.first_err_class));
    check(G_FIRST, "first_err_stream", 128'(got.first_err_stream), 128'(exp.first_err_stream));
    check(G_FIRST, "first_err_addr", 128'(got.first_err_addr), 128'(exp.first_err_addr));
    check(G_FIRST, "first_err_issue_ts", 128'(got.first_err_issue_ts),
          128'(exp.first_err_issue_ts));
    check(G_FIRST, "first_err_end_ts", 128'(got.first_err_end_ts), 128'(exp.first_err_end_ts));
  endfunction

  // In the middle of each cycle: outputs against the prediction, then the
  // model steps through the edge that ends the cycle with this cycle's pins.
  task run();
    forever begin
      dfs_pins_t p;
      dfs_outs_t o;
      @(negedge vif.clk);
      cycle = vif.cycle_no;
      o = sample_outs();
      p = sample_pins();
      outs_at[cycle] = o;
      pins_at[cycle] = p;
      compared_at[cycle] = model.attached;
      if (model.attached) compare(o, model.outputs());
      model.step(p);
      decision_at[cycle] = model.last;
      if (model.attached) cov.sample(p, model.last, o.cfg_applied);
      while (model.model_errors.size() > 0) begin
        string msg = model.model_errors.pop_front();
        n_mismatch[G_CONFIG]++;
        $display("[%0d] MODEL ERROR %s", cycle, msg);
      end
    end
  endtask

  function longint checks();
    longint total = 0;
    foreach (n_checks[g]) total += n_checks[g];
    return total;
  endfunction

  function longint mismatches();
    longint total = 0;
    foreach (n_mismatch[g]) total += n_mismatch[g];
    return total;
  endfunction

  // Groups that were never compared, or never compared against a non-zero
  // expectation: a check that never ran is not a pass.
  function string unchecked_groups(bit need_nonzero);
    string why = "";
    foreach (n_checks[g]) begin
      if (n_checks[g] == 0) why = {why, " ", group_name[g], " never checked;"};
      else if (need_nonzero && n_nonzero[g] == 0)
        why = {why, " ", group_name[g], " never non-zero;"};
    end
    return why;
  endfunction

  function void print_summary();
    for (int g = 0; g < GROUPS; g++)
    $display(
        "scoreboard %-14s: %0d checks, %0d against a non-zero value, %0d mismatches",
        group_name[g],
        n_checks[g],
        n_nonzero[g],
        n_mismatch[g]
    );
    $display("scoreboard: %0d unknown output values seen", n_unknown);
    $display(
        "model raised: CONFIG %0d, JUMP %0d, SHORT_FRAME %0d, LOST %0d, BURST %0d, UNPLACED %0d",
        model.raised_total[0], model.raised_total[1], model.raised_total[2], model.raised_total[3],
        model.raised_total[4], model.raised_total[5]);
  endfunction
endclass
