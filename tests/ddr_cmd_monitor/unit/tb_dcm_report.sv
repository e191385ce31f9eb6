// Unit bench for dcm_report: a small queue model drives the slot inputs and
// the framer's verdicts (last beat, missed beat) as a consistent queue would;
// output register, selection, release and events are checked every cycle.
module tb_dcm_report #(
    parameter int PEND_DEPTH = 8,
    parameter int BANKS      = 16,
    parameter int ROW_W      = 16,
    parameter int COL_W      = 10,
    parameter int TS_W       = 16
);
  localparam int BA_W = $clog2(BANKS);
  localparam int RANDOM_CYCLES = 30000;
  localparam int WATCHDOG_CYCLES = 60000;
  localparam int MAX_REPORTED_ERRORS = 30;

  // Encodings, typed in from the specification's tables.
  localparam int R_UNKNOWN = 0;
  localparam int R_KNOWN = 1;
  localparam int R_CONFIG = 2;
  localparam int L_FREE = 0;
  localparam int L_LIVE = 1;
  localparam int L_DONE = 2;
  localparam int L_ABANDONED = 3;
  localparam int RSN_NONE = 0;
  localparam int RSN_PRECHARGE = 1;
  localparam int RSN_PRECHARGE_ALL = 2;
  localparam int RSN_DEVICE_RESET = 3;
  localparam int RSN_ILLEGAL_CMD = 4;
  localparam int RSN_CLOSED_BANK = 5;
  localparam int RSN_DATA_CONFLICT = 6;
  localparam int RSN_DATA_INCOMPLETE = 7;
  localparam int RSN_UNFRAMED = 8;

  // ---------------------------------------------------------------- DUT ports
  logic                             clk;
  logic                             rst_n;
  logic [                 TS_W-1:0] ts_now;
  logic [         PEND_DEPTH*2-1:0] slot_life_flat;
  logic [         PEND_DEPTH*4-1:0] slot_reason_flat;
  logic [           PEND_DEPTH-1:0] slot_dir;
  logic [      PEND_DEPTH*BA_W-1:0] slot_bank_flat;
  logic [     PEND_DEPTH*ROW_W-1:0] slot_row_flat;
  logic [         PEND_DEPTH*2-1:0] slot_row_res_flat;
  logic [     PEND_DEPTH*COL_W-1:0] slot_col_flat;
  logic [         PEND_DEPTH*3-1:0] slot_bl_flat;
  logic [         PEND_DEPTH*2-1:0] slot_burst_res_flat;
  logic [      PEND_DEPTH*TS_W-1:0] slot_issue_ts_flat;
  logic [      PEND_DEPTH*TS_W-1:0] slot_end_ts_flat;
  logic [PEND_DEPTH*PEND_DEPTH-1:0] slot_older_flat;
  logic [           PEND_DEPTH-1:0] slot_complete;
  logic [           PEND_DEPTH-1:0] slot_incomplete;
  logic                             m_txn_valid;
  logic                             m_txn_ready;
  logic                             m_txn_outcome;
  logic [                      3:0] m_txn_reason;
  logic                             m_txn_dir;
  logic [                 BA_W-1:0] m_txn_bank;
  logic [                ROW_W-1:0] m_txn_row;
  logic [                      1:0] m_txn_row_flag;
  logic [                COL_W-1:0] m_txn_col;
  logic [                      2:0] m_txn_burst_len;
  logic [                      1:0] m_txn_burst_flag;
  logic [                 TS_W-1:0] m_txn_issue_ts;
  logic [                 TS_W-1:0] m_txn_end_ts;
  logic [           PEND_DEPTH-1:0] slot_release;
  logic                             rpt_load;
  logic                             rpt_abandoned;

  dcm_report #(
      .PEND_DEPTH(PEND_DEPTH),
      .BA_W      (BA_W),
      .ROW_W     (ROW_W),
      .COL_W     (COL_W),
      .TS_W      (TS_W)
  ) dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .ts_now             (ts_now),
      .slot_life_flat     (slot_life_flat),
      .slot_reason_flat   (slot_reason_flat),
      .slot_dir           (slot_dir),
      .slot_bank_flat     (slot_bank_flat),
      .slot_row_flat      (slot_row_flat),
      .slot_row_res_flat  (slot_row_res_flat),
      .slot_col_flat      (slot_col_flat),
      .slot_bl_flat       (slot_bl_flat),
      .slot_burst_res_flat(slot_burst_res_flat),
      .slot_issue_ts_flat (slot_issue_ts_flat),
      .slot_end_ts_flat   (slot_end_ts_flat),
      .slot_older_flat    (slot_older_flat),
      .slot_complete      (slot_complete),
      .slot_incomplete    (slot_incomplete),
      .m_txn_valid        (m_txn_valid),
      .m_txn_ready        (m_txn_ready),
      .m_txn_outcome      (m_txn_outcome),
      .m_txn_reason       (m_txn_reason),
      .m_txn_dir          (m_txn_dir),
      .m_txn_bank         (m_txn_bank),
      .m_txn_row          (m_txn_row),
      .m_txn_row_flag     (m_txn_row_flag),
      .m_txn_col          (m_txn_col),
      .m_txn_burst_len    (m_txn_burst_len),
      .m_txn_burst_flag   (m_txn_burst_flag),
      .m_txn_issue_ts     (m_txn_issue_ts),
      .m_txn_end_ts       (m_txn_end_ts),
      .slot_release       (slot_release),
      .rpt_load           (rpt_load),
      .rpt_abandoned      (rpt_abandoned)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("TEST FAILED: tb_dcm_report watchdog expired after %0d cycles", WATCHDOG_CYCLES);
    $fatal(1);
  end

  // ------------------------------------------------------- check bookkeeping
  int checks;
  int errors;
  int cycle_no;

  task automatic expect_eq(input string what, input logic [63:0] got, input logic [63:0] want);
    checks++;
    if (got !== want) begin
      errors++;
      if (errors <= MAX_REPORTED_ERRORS)
        $display("ERROR cycle %0d: %s got 0x%0h expected 0x%0h", cycle_no, what, got, want);
    end
  endtask

  function automatic bit coin();
    return $urandom_range(1, 0) == 1;
  endfunction

  // --------------------------------------------------------- the queue model
  // Slot state after the last edge, kept as a consistent queue keeps it.
  int q_life[PEND_DEPTH];
  int q_reason[PEND_DEPTH];
  int q_dir[PEND_DEPTH];
  int q_bank[PEND_DEPTH];
  longint q_row[PEND_DEPTH];
  int q_row_res[PEND_DEPTH];
  int q_col[PEND_DEPTH];
  int q_bl[PEND_DEPTH];
  int q_burst_res[PEND_DEPTH];
  longint q_issue_ts[PEND_DEPTH];
  longint q_end_ts[PEND_DEPTH];
  longint q_seq[PEND_DEPTH];
  // Finished in step 2 (last beat or missed beat) and not loaded then: kept by
  // a stall or behind a kept slot, for the coverage counts only.
  bit q_step2[PEND_DEPTH];
  longint seq_next;
  longint ts_model;
  bit model_valid;

  // --------------------------------------------------- the report register
  bit r_valid;
  int r_outcome;
  int r_reason;
  int r_dir;
  int r_bank;
  longint r_row;
  int r_row_flag;
  int r_col;
  int r_bl;
  int r_burst_flag;
  longint r_issue_ts;
  longint r_end_ts;

  // Combinational results of the last cycle, for directed checks.
  logic [PEND_DEPTH-1:0] seen_release;
  logic seen_load;
  logic seen_abandoned;
  longint seen_ts;

  typedef struct {
    bit rst;
    bit ready;
    // Allocation to the lowest FREE slot: LIVE, or finished at once.
    bit alloc;
    bit alloc_live;
    int alloc_reason;
    int alloc_dir;
    int alloc_bank;
    longint alloc_row;
    int alloc_row_res;
    int alloc_col;
    int alloc_bl;
    int alloc_burst_res;
    // Last beat of one LIVE slot (-1: none).
    int complete_slot;
    // Missed beat of one LIVE slot (-1: none); never with a last beat, since
    // only one window is active.
    int incomplete_slot;
    // LIVE slots abandoned in this cycle, with their reason.
    logic [PEND_DEPTH-1:0] abandon_mask;
    int abandon_reason;
  } stim_t;

  function automatic stim_t idle_stim();
    stim_t st;
    st.rst = 1'b0;
    st.ready = 1'b1;
    st.alloc = 1'b0;
    st.alloc_live = 1'b1;
    st.alloc_reason = RSN_NONE;
    st.alloc_dir = 0;
    st.alloc_bank = 0;
    st.alloc_row = 0;
    st.alloc_row_res = R_KNOWN;
    st.alloc_col = 0;
    st.alloc_bl = 1;
    st.alloc_burst_res = R_KNOWN;
    st.complete_slot = -1;
    st.incomplete_slot = -1;
    st.abandon_mask = '0;
    st.abandon_reason = RSN_NONE;
    return st;
  endfunction

  function automatic int lowest_free();
    for (int s = 0; s < PEND_DEPTH; s++) if (q_life[s] == L_FREE) return s;
    return -1;
  endfunction

  function automatic int count_used();
    int n = 0;
    for (int s = 0; s < PEND_DEPTH; s++) if (q_life[s] != L_FREE) n++;
    return n;
  endfunction

  function automatic int oldest_finished();
    int best = -1;
    for (int s = 0; s < PEND_DEPTH; s++)
    if (q_life[s] == L_DONE || q_life[s] == L_ABANDONED)
      if (best < 0 || q_seq[s] < q_seq[best]) best = s;
    return best;
  endfunction

  // Kept: finished in step 2 of an earlier cycle without being loaded, so DONE,
  // or ABANDONED with reason DATA_INCOMPLETE, at the start of the cycle.
  function automatic bit is_kept(input int life, input int reason);
    return life == L_DONE || (life == L_ABANDONED && reason == RSN_DATA_INCOMPLETE);
  endfunction

  function automatic int oldest_kept();
    int best = -1;
    for (int s = 0; s < PEND_DEPTH; s++)
    if (is_kept(q_life[s], q_reason[s])) if (best < 0 || q_seq[s] < q_seq[best]) best = s;
    return best;
  endfunction

  function automatic int count_kept();
    int n = 0;
    for (int s = 0; s < PEND_DEPTH; s++) if (is_kept(q_life[s], q_reason[s])) n++;
    return n;
  endfunction

  function automatic longint rand64();
    return {32'($urandom()), 32'($urandom())};
  endfunction

  // Slot inputs from the queue model. Fields the specification leaves open
  // (a FREE slot's fields, a LIVE slot's end stamp, the reason of a slot not
  // ABANDONED, age bits of pairs with a FREE slot) carry random values, so
  // the report cannot lean on them.
  task automatic drive_slots(input logic [PEND_DEPTH-1:0] complete_v,
                             input logic [PEND_DEPTH-1:0] incomplete_v);
    for (int s = 0; s < PEND_DEPTH; s++) begin
      bit used = (q_life[s] != L_FREE);
      slot_life_flat[s*2+:2] = 2'(q_life[s]);
      slot_reason_flat[s*4+:4] = (q_life[s] == L_ABANDONED) ? 4'(q_reason[s]) : 4'($urandom());
      slot_dir[s] = used ? q_dir[s][0] : coin();
      slot_bank_flat[s*BA_W+:BA_W] = used ? BA_W'(q_bank[s]) : BA_W'($urandom());
      slot_row_flat[s*ROW_W+:ROW_W] = used ? ROW_W'(q_row[s]) : ROW_W'($urandom());
      slot_row_res_flat[s*2+:2] = used ? 2'(q_row_res[s]) : 2'($urandom());
      slot_col_flat[s*COL_W+:COL_W] = used ? COL_W'(q_col[s]) : COL_W'($urandom());
      slot_bl_flat[s*3+:3] = used ? 3'(q_bl[s]) : 3'($urandom());
      slot_burst_res_flat[s*2+:2] = used ? 2'(q_burst_res[s]) : 2'($urandom());
      slot_issue_ts_flat[s*TS_W+:TS_W] = used ? TS_W'(q_issue_ts[s]) : TS_W'(rand64());
      slot_end_ts_flat[s*TS_W+:TS_W] =
          (q_life[s] == L_DONE || q_life[s] == L_ABANDONED) ? TS_W'(q_end_ts[s]) : TS_W'(rand64());
      for (int j = 0; j < PEND_DEPTH; j++)
      if (j == s) slot_older_flat[s*PEND_DEPTH+j] = 1'b0;
      else if (used && q_life[j] != L_FREE) slot_older_flat[s*PEND_DEPTH+j] = (q_seq[j] < q_seq[s]);
      else slot_older_flat[s*PEND_DEPTH+j] = coin();
    end
    slot_complete   = complete_v;
    slot_incomplete = incomplete_v;
  endtask

  task automatic check_registered();
    expect_eq("m_txn_valid", 64'(m_txn_valid), 64'(r_valid));
    if (r_valid) begin
      expect_eq("m_txn_outcome", 64'(m_txn_outcome), 64'(r_outcome));
      expect_eq("m_txn_reason", 64'(m_txn_reason), 64'(r_reason));
      expect_eq("m_txn_dir", 64'(m_txn_dir), 64'(r_dir));
      expect_eq("m_txn_bank", 64'(m_txn_bank), 64'(r_bank));
      expect_eq("m_txn_row", 64'(m_txn_row), 64'(r_row));
      expect_eq("m_txn_row_flag", 64'(m_txn_row_flag), 64'(r_row_flag));
      expect_eq("m_txn_col", 64'(m_txn_col), 64'(r_col));
      expect_eq("m_txn_burst_len", 64'(m_txn_burst_len), 64'(r_bl));
      expect_eq("m_txn_burst_flag", 64'(m_txn_burst_flag), 64'(r_burst_flag));
      expect_eq("m_txn_issue_ts", 64'(m_txn_issue_ts), 64'(r_issue_ts));
      expect_eq("m_txn_end_ts", 64'(m_txn_end_ts), 64'(r_end_ts));
    end
  endtask

  // One S1 cycle, entered 1 time unit after a rising edge; runs only in the
  // cycle engine below so that the simulator builds its body once.
  task automatic do_cycle(input stim_t st);
    logic [PEND_DEPTH-1:0] complete_v;
    logic [PEND_DEPTH-1:0] incomplete_v;
    logic [PEND_DEPTH-1:0] release_v;
    bit can_load;
    int sel;
    bit sel_bypass;
    bit sel_missed;
    int target;

    cycle_no++;
    if (model_valid) check_registered();

    complete_v = '0;
    if (st.complete_slot >= 0) complete_v[st.complete_slot] = 1'b1;
    incomplete_v = '0;
    if (st.incomplete_slot >= 0) incomplete_v[st.incomplete_slot] = 1'b1;
    rst_n = !st.rst;
    ts_now = TS_W'(ts_model);
    m_txn_ready = st.ready;
    drive_slots(complete_v, incomplete_v);

    // Selection, from the "Report" section, only when the register can load:
    // the oldest kept slot first; else the slot finishing in this cycle
    // (completing, else abandoned by its missed beat), stamped now; else the
    // oldest finished slot. A slot finishing now and not selected stays in the
    // queue below, DONE or ABANDONED DATA_INCOMPLETE, as the queue keeps it.
    can_load = !r_valid || st.ready;
    sel = -1;
    sel_bypass = 1'b0;
    sel_missed = 1'b0;
    if (can_load) begin
      if (oldest_kept() >= 0) sel = oldest_kept();
      else if (st.complete_slot >= 0) begin
        sel = st.complete_slot;
        sel_bypass = 1'b1;
      end else if (st.incomplete_slot >= 0) begin
        sel = st.incomplete_slot;
        sel_bypass = 1'b1;
        sel_missed = 1'b1;
      end else sel = oldest_finished();
    end
    release_v = '0;
    if (sel >= 0) release_v[sel] = 1'b1;

    #6;

    seen_release = slot_release;
    seen_load = rpt_load;
    seen_abandoned = rpt_abandoned;
    seen_ts = ts_model;
    if (model_valid && !st.rst) begin
      expect_eq("slot_release", 64'(slot_release), 64'(release_v));
      expect_eq("rpt_load", 64'(rpt_load), 64'(sel >= 0));
      expect_eq("rpt_abandoned", 64'(rpt_abandoned),
                64'(sel >= 0 && (sel_missed || (!sel_bypass && q_life[sel] == L_ABANDONED))));
    end

    // The output register.
    if (st.rst) r_valid = 1'b0;
    else if (can_load) begin
      r_valid = (sel >= 0);
      if (sel >= 0) begin
        r_outcome = (sel_missed || (!sel_bypass && q_life[sel] == L_ABANDONED)) ? 1 : 0;
        r_reason = sel_missed ? RSN_DATA_INCOMPLETE : (r_outcome != 0) ? q_reason[sel] : RSN_NONE;
        r_dir = q_dir[sel];
        r_bank = q_bank[sel];
        r_row = q_row[sel];
        r_row_flag = q_row_res[sel];
        r_col = q_col[sel];
        r_bl = q_bl[sel];
        r_burst_flag = q_burst_res[sel];
        r_issue_ts = q_issue_ts[sel];
        r_end_ts = sel_bypass ? ts_model : q_end_ts[sel];
      end
    end

    // The queue: release, complete, missed beat, abandon, allocate; monitor
    // reset first.
    if (st.rst) begin
      for (int s = 0; s < PEND_DEPTH; s++) q_life[s] = L_FREE;
      ts_model = 0;
      model_valid = 1'b1;
    end else begin
      target = lowest_free();
      for (int s = 0; s < PEND_DEPTH; s++) begin
        if (release_v[s]) q_life[s] = L_FREE;
        else if (complete_v[s]) begin
          q_life[s]   = L_DONE;
          q_end_ts[s] = ts_model;
          q_step2[s]  = 1'b1;
        end else if (incomplete_v[s]) begin
          q_life[s]   = L_ABANDONED;
          q_reason[s] = RSN_DATA_INCOMPLETE;
          q_end_ts[s] = ts_model;
          q_step2[s]  = 1'b1;
        end else if (st.abandon_mask[s] && q_life[s] == L_LIVE) begin
          q_life[s]   = L_ABANDONED;
          q_reason[s] = st.abandon_reason;
          q_end_ts[s] = ts_model;
          q_step2[s]  = 1'b0;
        end
      end
      if (st.alloc && target >= 0) begin
        q_life[target] = st.alloc_live ? L_LIVE : L_ABANDONED;
        q_reason[target] = st.alloc_reason;
        q_dir[target] = st.alloc_dir;
        q_bank[target] = st.alloc_bank % BANKS;
        q_row_res[target] = st.alloc_row_res;
        q_row[target] = (st.alloc_row_res == R_KNOWN) ? (st.alloc_row & ((64'd1 << ROW_W) - 1)) : 0;
        q_col[target] = st.alloc_col & ((1 << COL_W) - 1);
        q_burst_res[target] = st.alloc_burst_res;
        q_bl[target] = (st.alloc_burst_res == R_UNKNOWN) ? 0 : st.alloc_bl;
        q_issue_ts[target] = ts_model;
        q_end_ts[target] = ts_model;
        q_seq[target] = seq_next++;
        q_step2[target] = 1'b0;
      end
      ts_model = (ts_model + 1) & ((64'd1 << TS_W) - 1);
    end

    @(posedge clk);
    #1;
  endtask

  // The cycle engine: tests hand it one stimulus per cycle and wait for it.
  stim_t pending_stim;
  bit stim_valid;

  initial begin
    stim_valid = 1'b0;
    forever begin
      wait (stim_valid);
      do_cycle(pending_stim);
      stim_valid = 1'b0;
    end
  end

  task automatic step(input stim_t st);
    pending_stim = st;
    stim_valid   = 1'b1;
    wait (!stim_valid);
  endtask

  // ------------------------------------------------------- directed helpers
  function automatic stim_t alloc_stim(input bit ready, input bit live, input int reason,
                                       input int col);
    stim_t st = idle_stim();
    st.ready = ready;
    st.alloc = 1'b1;
    st.alloc_live = live;
    st.alloc_reason = live ? RSN_NONE : reason;
    st.alloc_dir = col % 2;
    st.alloc_bank = col % BANKS;
    st.alloc_row = 64'h1000 + 64'(col);
    st.alloc_row_res = (col % 3 == 0) ? R_UNKNOWN : R_KNOWN;
    st.alloc_col = col;
    st.alloc_bl = 1 + col % 4;
    st.alloc_burst_res = (reason == RSN_UNFRAMED) ? R_UNKNOWN : R_CONFIG;
    return st;
  endfunction

  function automatic stim_t complete_stim(input bit ready, input int slot);
    stim_t st = idle_stim();
    st.ready = ready;
    st.complete_slot = slot;
    return st;
  endfunction

  function automatic stim_t incomplete_stim(input bit ready, input int slot);
    stim_t st = idle_stim();
    st.ready = ready;
    st.incomplete_slot = slot;
    return st;
  endfunction

  function automatic stim_t abandon_stim(input bit ready, input int slot, input int reason);
    stim_t st = idle_stim();
    st.ready = ready;
    st.abandon_mask = PEND_DEPTH'(1) << slot;
    st.abandon_reason = reason;
    return st;
  endfunction

  task automatic monitor_reset(input int cycles);
    stim_t st = idle_stim();
    st.rst = 1'b1;
    for (int i = 0; i < cycles; i++) step(st);
  endtask

  task automatic drain();
    for (int i = 0; i < 64 && (count_used() > 0 || r_valid); i++) step(idle_stim());
    expect_eq("directed drained", 64'(count_used()), 64'd0);
    expect_eq("directed valid low when nothing is left", 64'(m_txn_valid), 64'd0);
  endtask

  task automatic expect_report(input int col, input int outcome, input int reason);
    expect_eq("directed m_txn_valid", 64'(m_txn_valid), 64'd1);
    expect_eq("directed m_txn_col", 64'(m_txn_col), 64'(col));
    expect_eq("directed m_txn_outcome", 64'(m_txn_outcome), 64'(outcome));
    expect_eq("directed m_txn_reason", 64'(m_txn_reason), 64'(reason));
  endtask

  // ------------------------------------------------------------ directed tests
  task automatic test_kept_before_bypass();
    logic [TS_W-1:0] kept_ts;
    logic [TS_W-1:0] now_ts;
    $display(
        "[tb_dcm_report] kept completion, then the one completing after the stall, then older abandons");
    // Slot 0 finishes at once and loads into the empty register at once;
    // with ready low it then holds.
    step(alloc_stim(1'b0, 1'b0, RSN_CLOSED_BANK, 10));
    step(alloc_stim(1'b0, 1'b0, RSN_UNFRAMED, 11));
    expect_eq("directed load into empty register", 64'(seen_load), 64'd1);
    expect_eq("directed abandoned load", 64'(seen_abandoned), 64'd1);
    expect_eq("directed release slot 0", 64'(seen_release), 64'b1);
    expect_report(10, 1, RSN_CLOSED_BANK);
    // Slot 0 is FREE again and takes col 12; col 13 goes to slot 2. Ages:
    // slot 1 (col 11), slot 0 (col 12), slot 2 (col 13).
    step(alloc_stim(1'b0, 1'b1, RSN_NONE, 12));
    step(alloc_stim(1'b0, 1'b1, RSN_NONE, 13));
    // Slot 0 completes during the stall: no release, it is kept as DONE, and
    // the outputs hold.
    step(complete_stim(1'b0, 0));
    kept_ts = TS_W'(seen_ts);
    expect_eq("directed no release while stalled", 64'(seen_release), 64'd0);
    expect_eq("directed no load while stalled", 64'(seen_load), 64'd0);
    expect_report(10, 1, RSN_CLOSED_BANK);
    // Slot 2's last beat with ready high: the kept slot 0 goes first, with the
    // stamp of its own last beat; slot 2 is not released and is kept as DONE.
    step(complete_stim(1'b1, 2));
    now_ts = TS_W'(seen_ts);
    expect_eq("directed kept release", 64'(seen_release), 64'b001);
    expect_eq("directed kept not abandoned", 64'(seen_abandoned), 64'd0);
    expect_report(12, 0, RSN_NONE);
    expect_eq("directed kept end ts", 64'(m_txn_end_ts), 64'(kept_ts));
    // Slot 2 next, with the stamp of its last beat, one cycle late; the older
    // UNFRAMED abandon still waits.
    step(idle_stim());
    expect_eq("directed second kept release", 64'(seen_release), 64'b100);
    expect_eq("directed second kept not abandoned", 64'(seen_abandoned), 64'd0);
    expect_report(13, 0, RSN_NONE);
    expect_eq("directed second kept end ts", 64'(m_txn_end_ts), 64'(now_ts));
    step(idle_stim());
    expect_eq("directed UNFRAMED release", 64'(seen_release), 64'b010);
    expect_report(11, 1, RSN_UNFRAMED);
    expect_eq("directed UNFRAMED burst flag", 64'(m_txn_burst_flag), 64'(R_UNKNOWN));
    expect_eq("directed UNFRAMED burst code", 64'(m_txn_burst_len), 64'd0);
    step(idle_stim());
    expect_eq("directed valid low when empty", 64'(m_txn_valid), 64'd0);
    drain();
  endtask

  task automatic test_age_order();
    $display("[tb_dcm_report] oldest finished first, by the age matrix");
    // Slot 0 loads at once and frees, so col 22 reuses it: ages are slot 1
    // (col 21), slot 0 (col 22), slot 2 (col 23).
    step(alloc_stim(1'b0, 1'b0, RSN_DATA_CONFLICT, 20));
    step(alloc_stim(1'b0, 1'b1, RSN_NONE, 21));
    step(alloc_stim(1'b0, 1'b1, RSN_NONE, 22));
    step(alloc_stim(1'b0, 1'b1, RSN_NONE, 23));
    expect_report(20, 1, RSN_DATA_CONFLICT);
    // Finish them in the order slot 2, slot 0, slot 1 while stalled.
    step(abandon_stim(1'b0, 2, RSN_PRECHARGE));
    step(abandon_stim(1'b0, 0, RSN_DEVICE_RESET));
    step(complete_stim(1'b0, 1));
    expect_report(20, 1, RSN_DATA_CONFLICT);
    // Age order, neither index nor finish order: slots 1, 0, 2.
    step(idle_stim());
    expect_eq("directed age release slot 1", 64'(seen_release), 64'b010);
    expect_report(21, 0, RSN_NONE);
    step(idle_stim());
    expect_eq("directed age release slot 0", 64'(seen_release), 64'b001);
    expect_report(22, 1, RSN_DEVICE_RESET);
    step(idle_stim());
    expect_eq("directed age release slot 2", 64'(seen_release), 64'b100);
    expect_report(23, 1, RSN_PRECHARGE);
    step(idle_stim());
    expect_eq("directed nothing left", 64'(m_txn_valid), 64'd0);
    expect_eq("directed no release when empty", 64'(seen_release), 64'd0);
    expect_eq("directed no load when empty", 64'(seen_load), 64'd0);
    drain();
  endtask

  task automatic test_backpressure();
    stim_t st;
    $display("[tb_dcm_report] valid/ready back-pressure and monitor reset");
    step(alloc_stim(1'b0, 1'b0, RSN_CLOSED_BANK, 30));
    step(alloc_stim(1'b0, 1'b0, RSN_DATA_CONFLICT, 31));
    for (int i = 0; i < 5; i++) begin
      step(complete_stim(1'b0, -1));
      expect_report(30, 1, RSN_CLOSED_BANK);
      expect_eq("directed held, no release", 64'(seen_release), 64'd0);
      expect_eq("directed held, no load", 64'(seen_load), 64'd0);
    end
    // Transfer and load of the next one at the same edge.
    step(idle_stim());
    expect_eq("directed load at transfer", 64'(seen_load), 64'd1);
    expect_report(31, 1, RSN_DATA_CONFLICT);
    // Monitor reset empties the register.
    step(alloc_stim(1'b0, 1'b0, RSN_CLOSED_BANK, 32));
    monitor_reset(1);
    expect_eq("directed valid low after reset", 64'(m_txn_valid), 64'd0);
    st = idle_stim();
    st.ready = 1'b0;
    step(st);
    expect_eq("directed nothing after reset", 64'(m_txn_valid), 64'd0);
  endtask

  // A missed beat takes the route of a last beat: loaded in its own cycle
  // when nothing is kept, else kept as ABANDONED DATA_INCOMPLETE and loaded in
  // the order it finished.
  task automatic test_missed_beat();
    stim_t st;
    logic [TS_W-1:0] alloc_ts;
    logic [TS_W-1:0] missed_ts;
    logic [TS_W-1:0] complete_ts;
    $display(
        "[tb_dcm_report] missed beat: loaded in its own cycle, behind a kept slot, kept while stalled");
    // Alone: slot 0 misses its beat with nothing else finished and the
    // register empty: it loads in that cycle, stamped now, and is released.
    step(alloc_stim(1'b1, 1'b1, RSN_NONE, 40));
    alloc_ts = TS_W'(seen_ts);
    expect_eq("directed missed alone, nothing before", 64'(m_txn_valid), 64'd0);
    step(incomplete_stim(1'b1, 0));
    expect_eq("directed missed alone load", 64'(seen_load), 64'd1);
    expect_eq("directed missed alone release", 64'(seen_release), 64'b1);
    expect_eq("directed missed alone abandoned", 64'(seen_abandoned), 64'd1);
    expect_report(40, 1, RSN_DATA_INCOMPLETE);
    expect_eq("directed missed alone end ts", 64'(m_txn_end_ts), 64'(TS_W'(seen_ts)));
    expect_eq("directed missed alone issue ts", 64'(m_txn_issue_ts), 64'(alloc_ts));
    expect_eq("directed missed alone dir", 64'(m_txn_dir), 64'(40 % 2));
    expect_eq("directed missed alone bank", 64'(m_txn_bank), 64'(40 % BANKS));
    expect_eq("directed missed alone row", 64'(m_txn_row), 64'h1000 + 64'd40);
    expect_eq("directed missed alone row flag", 64'(m_txn_row_flag), 64'(R_KNOWN));
    expect_eq("directed missed alone burst code", 64'(m_txn_burst_len), 64'(1 + 40 % 4));
    expect_eq("directed missed alone burst flag", 64'(m_txn_burst_flag), 64'(R_CONFIG));
    step(idle_stim());
    expect_eq("directed missed alone, nothing after", 64'(m_txn_valid), 64'd0);
    expect_eq("directed missed alone, no second release", 64'(seen_release), 64'd0);
    drain();

    // Behind a kept completion, ahead of older finished slots. Slot 0 (col
    // 50) loads into the empty register and the stall holds it; col 51 is
    // finished in slot 1, col 52 takes slot 0 again and completes during the
    // stall, col 53 in slot 2. Ages: slot 1, slot 0, slot 2.
    step(alloc_stim(1'b0, 1'b0, RSN_CLOSED_BANK, 50));
    step(alloc_stim(1'b0, 1'b0, RSN_DATA_CONFLICT, 51));
    expect_eq("directed first load", 64'(seen_release), 64'b001);
    step(alloc_stim(1'b0, 1'b1, RSN_NONE, 52));
    step(alloc_stim(1'b0, 1'b1, RSN_NONE, 53));
    step(complete_stim(1'b0, 0));
    complete_ts = TS_W'(seen_ts);
    expect_eq("directed completion held", 64'(seen_release), 64'd0);
    expect_report(50, 1, RSN_CLOSED_BANK);
    // Ready high: slot 2 misses its beat at the edge that transfers col 50;
    // the kept completion goes first and slot 2 is kept as ABANDONED.
    step(incomplete_stim(1'b1, 2));
    missed_ts = TS_W'(seen_ts);
    expect_eq("directed kept before missed release", 64'(seen_release), 64'b001);
    expect_eq("directed kept before missed load", 64'(seen_load), 64'd1);
    expect_eq("directed kept before missed not abandoned", 64'(seen_abandoned), 64'd0);
    expect_report(52, 0, RSN_NONE);
    expect_eq("directed kept before missed end ts", 64'(m_txn_end_ts), 64'(complete_ts));
    // Then the missed beat, kept, with the stamp of its cycle, ahead of the
    // older finished slot 1.
    step(idle_stim());
    expect_eq("directed missed after kept release", 64'(seen_release), 64'b100);
    expect_eq("directed missed after kept abandoned", 64'(seen_abandoned), 64'd1);
    expect_report(53, 1, RSN_DATA_INCOMPLETE);
    expect_eq("directed missed after kept end ts", 64'(m_txn_end_ts), 64'(missed_ts));
    step(idle_stim());
    expect_eq("directed then oldest slot 1", 64'(seen_release), 64'b010);
    expect_report(51, 1, RSN_DATA_CONFLICT);
    step(idle_stim());
    expect_eq("directed nothing left after missed behind kept", 64'(m_txn_valid), 64'd0);
    drain();

    // During a stall: slot 1 (col 61, older) misses its beat and slot 0
    // (col 62) completes while col 60 is held; both are kept, and col 61
    // goes first as the oldest, with the stamp of its missed beat.
    step(alloc_stim(1'b0, 1'b0, RSN_CLOSED_BANK, 60));
    step(alloc_stim(1'b0, 1'b1, RSN_NONE, 61));
    step(alloc_stim(1'b0, 1'b1, RSN_NONE, 62));
    step(incomplete_stim(1'b0, 1));
    missed_ts = TS_W'(seen_ts);
    expect_eq("directed missed while stalled, no release", 64'(seen_release), 64'd0);
    expect_eq("directed missed while stalled, no load", 64'(seen_load), 64'd0);
    expect_report(60, 1, RSN_CLOSED_BANK);
    step(complete_stim(1'b0, 0));
    complete_ts = TS_W'(seen_ts);
    expect_report(60, 1, RSN_CLOSED_BANK);
    step(idle_stim());
    expect_eq("directed kept missed beat released", 64'(seen_release), 64'b010);
    expect_eq("directed kept missed beat abandoned", 64'(seen_abandoned), 64'd1);
    expect_report(61, 1, RSN_DATA_INCOMPLETE);
    expect_eq("directed kept missed beat end ts", 64'(m_txn_end_ts), 64'(missed_ts));
    step(idle_stim());
    expect_eq("directed kept completion released", 64'(seen_release), 64'b001);
    expect_report(62, 0, RSN_NONE);
    expect_eq("directed kept completion end ts", 64'(m_txn_end_ts), 64'(complete_ts));
    drain();

    // Monitor reset: a missed beat at an edge with rst_n low loads nothing.
    // After it the time stamp restarts at 0, so a column command in the first
    // cycle (stamp 0) that misses its beat in the next is stamped 1.
    step(alloc_stim(1'b1, 1'b1, RSN_NONE, 70));
    st = incomplete_stim(1'b1, 0);
    st.rst = 1'b1;
    step(st);
    expect_eq("directed missed beat in reset, valid low", 64'(m_txn_valid), 64'd0);
    step(alloc_stim(1'b1, 1'b1, RSN_NONE, 71));
    expect_eq("directed first stamp after reset", 64'(seen_ts), 64'd0);
    step(incomplete_stim(1'b1, 0));
    expect_eq("directed missed after reset release", 64'(seen_release), 64'b1);
    expect_report(71, 1, RSN_DATA_INCOMPLETE);
    expect_eq("directed missed after reset end ts", 64'(m_txn_end_ts), 64'd1);
    expect_eq("directed missed after reset issue ts", 64'(m_txn_issue_ts), 64'd0);
    drain();
  endtask

  // A completion kept during a stall goes before the one completing in the
  // first cycle the register can load; that one is kept in turn and follows.
  task automatic test_kept_first();
    logic [TS_W-1:0] kept_issue_ts;
    logic [TS_W-1:0] kept_ts;
    logic [TS_W-1:0] now_ts;
    $display(
        "[tb_dcm_report] kept completion before the one completing in the first loadable cycle");
    // Col 80 finishes at once in slot 0 and takes the empty register; the
    // stall holds it. Col 81 in slot 1, col 82 in slot 0 again.
    step(alloc_stim(1'b0, 1'b0, RSN_CLOSED_BANK, 80));
    step(alloc_stim(1'b0, 1'b1, RSN_NONE, 81));
    kept_issue_ts = TS_W'(seen_ts);
    expect_eq("directed kept-first col 80 loads", 64'(seen_release), 64'b001);
    step(alloc_stim(1'b0, 1'b1, RSN_NONE, 82));
    step(complete_stim(1'b0, 1));
    kept_ts = TS_W'(seen_ts);
    expect_eq("directed kept-first stalled, no release", 64'(seen_release), 64'd0);
    expect_eq("directed kept-first stalled, no load", 64'(seen_load), 64'd0);
    expect_report(80, 1, RSN_CLOSED_BANK);
    // First cycle the register can load: col 82 completes now, col 81 is kept.
    step(complete_stim(1'b1, 0));
    now_ts = TS_W'(seen_ts);
    expect_eq("directed kept-first release of the kept slot", 64'(seen_release), 64'b010);
    expect_eq("directed kept-first load", 64'(seen_load), 64'd1);
    expect_eq("directed kept-first not abandoned", 64'(seen_abandoned), 64'd0);
    expect_report(81, 0, RSN_NONE);
    expect_eq("directed kept-first end ts", 64'(m_txn_end_ts), 64'(kept_ts));
    expect_eq("directed kept-first issue ts", 64'(m_txn_issue_ts), 64'(kept_issue_ts));
    expect_eq("directed kept-first dir", 64'(m_txn_dir), 64'(81 % 2));
    expect_eq("directed kept-first bank", 64'(m_txn_bank), 64'(81 % BANKS));
    // Col 81 is one of the UNKNOWN rows of alloc_stim (col % 3 == 0).
    expect_eq("directed kept-first row flag", 64'(m_txn_row_flag), 64'(R_UNKNOWN));
    expect_eq("directed kept-first row", 64'(m_txn_row), 64'd0);
    // Col 82, now DONE in slot 0, is loaded next with the stamp of its last
    // beat, one cycle late.
    step(idle_stim());
    expect_eq("directed kept-first then the new one", 64'(seen_release), 64'b001);
    expect_eq("directed kept-first new one load", 64'(seen_load), 64'd1);
    expect_eq("directed kept-first new one not abandoned", 64'(seen_abandoned), 64'd0);
    expect_report(82, 0, RSN_NONE);
    expect_eq("directed kept-first new one end ts", 64'(m_txn_end_ts), 64'(now_ts));
    step(idle_stim());
    expect_eq("directed kept-first nothing left", 64'(m_txn_valid), 64'd0);
    expect_eq("directed kept-first no release left", 64'(seen_release), 64'd0);
    drain();
  endtask

  // Kept slots of both kinds: a missed beat kept during a stall goes before a
  // new completion, and a new missed beat waits behind a kept completion.
  task automatic test_kept_missed();
    logic [TS_W-1:0] first_ts;
    logic [TS_W-1:0] now_ts;
    $display(
        "[tb_dcm_report] kept missed beat before a new completion; new missed beat behind a kept DONE");
    // Col 84 holds the register; col 85 (slot 1) misses its beat during the
    // stall; col 86 (slot 0) completes in the first loadable cycle.
    step(alloc_stim(1'b0, 1'b0, RSN_CLOSED_BANK, 84));
    step(alloc_stim(1'b0, 1'b1, RSN_NONE, 85));
    step(alloc_stim(1'b0, 1'b1, RSN_NONE, 86));
    step(incomplete_stim(1'b0, 1));
    first_ts = TS_W'(seen_ts);
    expect_eq("directed kept missed, stalled, no release", 64'(seen_release), 64'd0);
    expect_report(84, 1, RSN_CLOSED_BANK);
    step(complete_stim(1'b1, 0));
    now_ts = TS_W'(seen_ts);
    expect_eq("directed kept missed released first", 64'(seen_release), 64'b010);
    expect_eq("directed kept missed abandoned", 64'(seen_abandoned), 64'd1);
    expect_report(85, 1, RSN_DATA_INCOMPLETE);
    expect_eq("directed kept missed end ts", 64'(m_txn_end_ts), 64'(first_ts));
    step(idle_stim());
    expect_eq("directed completion after kept missed", 64'(seen_release), 64'b001);
    expect_eq("directed completion after kept missed, not abandoned", 64'(seen_abandoned), 64'd0);
    expect_report(86, 0, RSN_NONE);
    expect_eq("directed completion after kept missed end ts", 64'(m_txn_end_ts), 64'(now_ts));
    step(idle_stim());
    expect_eq("directed kept missed, nothing left", 64'(m_txn_valid), 64'd0);
    drain();

    // Col 87 holds the register; col 88 (slot 1) completes during the stall;
    // col 89 (slot 0) misses its beat in the first loadable cycle.
    step(alloc_stim(1'b0, 1'b0, RSN_CLOSED_BANK, 87));
    step(alloc_stim(1'b0, 1'b1, RSN_NONE, 88));
    step(alloc_stim(1'b0, 1'b1, RSN_NONE, 89));
    step(complete_stim(1'b0, 1));
    first_ts = TS_W'(seen_ts);
    expect_eq("directed kept DONE, stalled, no release", 64'(seen_release), 64'd0);
    expect_report(87, 1, RSN_CLOSED_BANK);
    step(incomplete_stim(1'b1, 0));
    now_ts = TS_W'(seen_ts);
    expect_eq("directed kept DONE before new missed beat", 64'(seen_release), 64'b010);
    expect_eq("directed kept DONE before new missed beat, load", 64'(seen_load), 64'd1);
    expect_eq("directed kept DONE before new missed beat, not abandoned", 64'(seen_abandoned),
              64'd0);
    expect_report(88, 0, RSN_NONE);
    expect_eq("directed kept DONE end ts", 64'(m_txn_end_ts), 64'(first_ts));
    step(idle_stim());
    expect_eq("directed new missed beat next", 64'(seen_release), 64'b001);
    expect_eq("directed new missed beat next, abandoned", 64'(seen_abandoned), 64'd1);
    expect_report(89, 1, RSN_DATA_INCOMPLETE);
    expect_eq("directed new missed beat end ts", 64'(m_txn_end_ts), 64'(now_ts));
    step(idle_stim());
    expect_eq("directed new missed beat, nothing left", 64'(m_txn_valid), 64'd0);
    drain();
  endtask

  // Two kept slots go by the age matrix, not by slot index or finish order;
  // a command abandon older than both waits until nothing is kept and
  // nothing finishes.
  task automatic test_kept_age();
    logic [TS_W-1:0] precharge_ts;
    logic [TS_W-1:0] ts_92;
    logic [TS_W-1:0] ts_93;
    logic [TS_W-1:0] ts_94;
    $display("[tb_dcm_report] two kept slots by age; an older PRECHARGE abandon waits");
    // Col 90 in slot 0 (to be precharged), col 91 finished at once in slot 1
    // takes the empty register and holds, col 92 in slot 2, col 93 in slot 1
    // again. Ages: slot 0 (col 90), slot 2 (col 92), slot 1 (col 93).
    step(alloc_stim(1'b0, 1'b1, RSN_NONE, 90));
    step(alloc_stim(1'b0, 1'b0, RSN_CLOSED_BANK, 91));
    step(alloc_stim(1'b0, 1'b1, RSN_NONE, 92));
    expect_eq("directed kept-age col 91 loads", 64'(seen_release), 64'b010);
    step(alloc_stim(1'b0, 1'b1, RSN_NONE, 93));
    step(abandon_stim(1'b0, 0, RSN_PRECHARGE));
    precharge_ts = TS_W'(seen_ts);
    // Col 93 (other direction, shorter latency) finishes before col 92; both
    // are kept. Col 94 goes to slot 3.
    step(complete_stim(1'b0, 1));
    ts_93 = TS_W'(seen_ts);
    step(complete_stim(1'b0, 2));
    ts_92 = TS_W'(seen_ts);
    step(alloc_stim(1'b0, 1'b1, RSN_NONE, 94));
    expect_eq("directed kept-age stalled, no release", 64'(seen_release), 64'd0);
    expect_report(91, 1, RSN_CLOSED_BANK);
    // The oldest kept slot, col 92 in slot 2, goes first: neither the lowest
    // index nor the first to finish, and not the older PRECHARGE.
    step(idle_stim());
    expect_eq("directed kept-age oldest kept first", 64'(seen_release), 64'b0100);
    expect_eq("directed kept-age oldest kept, not abandoned", 64'(seen_abandoned), 64'd0);
    expect_report(92, 0, RSN_NONE);
    expect_eq("directed kept-age col 92 end ts", 64'(m_txn_end_ts), 64'(ts_92));
    // Col 94 completes now: col 93 (kept) goes, col 94 is kept.
    step(complete_stim(1'b1, 3));
    ts_94 = TS_W'(seen_ts);
    expect_eq("directed kept-age second kept", 64'(seen_release), 64'b0010);
    expect_report(93, 0, RSN_NONE);
    expect_eq("directed kept-age col 93 end ts", 64'(m_txn_end_ts), 64'(ts_93));
    // Col 94 next; col 95 takes slot 1.
    step(alloc_stim(1'b1, 1'b1, RSN_NONE, 95));
    expect_eq("directed kept-age third kept", 64'(seen_release), 64'b1000);
    expect_report(94, 0, RSN_NONE);
    expect_eq("directed kept-age col 94 end ts", 64'(m_txn_end_ts), 64'(ts_94));
    // Nothing kept: col 95 completing now bypasses the older PRECHARGE.
    step(complete_stim(1'b1, 1));
    expect_eq("directed kept-age bypass after the kept ones", 64'(seen_release), 64'b0010);
    expect_report(95, 0, RSN_NONE);
    expect_eq("directed kept-age col 95 end ts", 64'(m_txn_end_ts), 64'(TS_W'(seen_ts)));
    // Nothing kept, nothing finishing: the PRECHARGE abandon at last.
    step(idle_stim());
    expect_eq("directed kept-age PRECHARGE last", 64'(seen_release), 64'b0001);
    expect_eq("directed kept-age PRECHARGE abandoned", 64'(seen_abandoned), 64'd1);
    expect_report(90, 1, RSN_PRECHARGE);
    expect_eq("directed kept-age PRECHARGE end ts", 64'(m_txn_end_ts), 64'(precharge_ts));
    step(idle_stim());
    expect_eq("directed kept-age nothing left", 64'(m_txn_valid), 64'd0);
    drain();
  endtask

  // With ready high throughout nothing is kept: each transaction finishing in
  // step 2 is loaded in its own cycle, ahead of an older command abandon.
  task automatic test_bypass_ready_high();
    stim_t st;
    logic [TS_W-1:0] precharge_ts;
    logic [TS_W-1:0] finish_ts;
    $display(
        "[tb_dcm_report] ready high throughout: finishing now before an older command abandon");
    step(alloc_stim(1'b1, 1'b1, RSN_NONE, 100));
    step(alloc_stim(1'b1, 1'b1, RSN_NONE, 101));
    // Slot 0 is precharged as col 102 takes slot 2.
    st = alloc_stim(1'b1, 1'b1, RSN_NONE, 102);
    st.abandon_mask = PEND_DEPTH'(1);
    st.abandon_reason = RSN_PRECHARGE_ALL;
    step(st);
    precharge_ts = TS_W'(seen_ts);
    expect_eq("directed ready-high nothing finished yet", 64'(m_txn_valid), 64'd0);
    // Col 101 completes with the PRECHARGE_ALL abandon waiting; col 103 takes
    // slot 3.
    st = alloc_stim(1'b1, 1'b1, RSN_NONE, 103);
    st.complete_slot = 1;
    step(st);
    finish_ts = TS_W'(seen_ts);
    expect_eq("directed ready-high completion release", 64'(seen_release), 64'b0010);
    expect_eq("directed ready-high completion not abandoned", 64'(seen_abandoned), 64'd0);
    expect_report(101, 0, RSN_NONE);
    expect_eq("directed ready-high completion end ts", 64'(m_txn_end_ts), 64'(finish_ts));
    // Col 102 misses its beat: loaded in its own cycle, still ahead.
    step(incomplete_stim(1'b1, 2));
    finish_ts = TS_W'(seen_ts);
    expect_eq("directed ready-high missed release", 64'(seen_release), 64'b0100);
    expect_eq("directed ready-high missed abandoned", 64'(seen_abandoned), 64'd1);
    expect_report(102, 1, RSN_DATA_INCOMPLETE);
    expect_eq("directed ready-high missed end ts", 64'(m_txn_end_ts), 64'(finish_ts));
    step(complete_stim(1'b1, 3));
    finish_ts = TS_W'(seen_ts);
    expect_eq("directed ready-high second completion release", 64'(seen_release), 64'b1000);
    expect_report(103, 0, RSN_NONE);
    expect_eq("directed ready-high second completion end ts", 64'(m_txn_end_ts), 64'(finish_ts));
    // A cycle with nothing finishing: the abandon goes.
    step(idle_stim());
    expect_eq("directed ready-high abandon last", 64'(seen_release), 64'b0001);
    expect_eq("directed ready-high abandon flagged", 64'(seen_abandoned), 64'd1);
    expect_report(100, 1, RSN_PRECHARGE_ALL);
    expect_eq("directed ready-high abandon end ts", 64'(m_txn_end_ts), 64'(precharge_ts));
    step(idle_stim());
    expect_eq("directed ready-high nothing left", 64'(m_txn_valid), 64'd0);
    drain();
  endtask

  // ------------------------------------------------------------- random phase
  int rst_left;
  bit stalled;
  int cov_bypass_over_finished;
  int cov_hold;
  int cov_loads;
  int cov_missed_alone;
  int cov_missed_over_finished;
  int cov_missed_held;
  int cov_kept_over_now;
  int cov_kept_over_complete;
  int cov_kept_over_missed;
  int cov_kept_missed_first;
  int cov_kept_over_older_abandon;
  int cov_kept_several;
  int cov_latency;
  // Ready high in every cycle since the last kept slot was loaded (or since a
  // monitor reset): the condition of the specification's latency figure.
  bit ready_clean;

  function automatic stim_t random_stim();
    stim_t st = idle_stim();
    int live_slots[$];
    int pick;
    if (rst_left == 0 && $urandom_range(2999, 0) == 0) rst_left = $urandom_range(3, 1);
    if (rst_left > 0) begin
      rst_left--;
      st.rst = 1'b1;
    end
    if ($urandom_range(39, 0) == 0) stalled = !stalled;
    st.ready = stalled ? ($urandom_range(7, 0) == 0) : ($urandom_range(7, 0) != 0);
    for (int s = 0; s < PEND_DEPTH; s++) if (q_life[s] == L_LIVE) live_slots.push_back(s);
    // At most one last beat or missed beat per cycle: only one window is
    // active.
    if (live_slots.size() > 0 && $urandom_range(3, 0) == 0) begin
      pick = live_slots[$urandom_range(live_slots.size()-1, 0)];
      if ($urandom_range(3, 0) == 0) st.incomplete_slot = pick;
      else st.complete_slot = pick;
    end
    if ($urandom_range(9, 0) == 0) begin
      st.abandon_mask = PEND_DEPTH'($urandom());
      if (st.complete_slot >= 0) st.abandon_mask[st.complete_slot] = 1'b0;
      if (st.incomplete_slot >= 0) st.abandon_mask[st.incomplete_slot] = 1'b0;
      pick = $urandom_range(4, 0);
      st.abandon_reason = (pick == 0) ? RSN_PRECHARGE : (pick == 1) ? RSN_PRECHARGE_ALL :
          (pick == 2) ? RSN_DEVICE_RESET : (pick == 3) ? RSN_ILLEGAL_CMD : RSN_DATA_INCOMPLETE;
    end
    if ($urandom_range(9, 0) < 4) begin
      st.alloc = 1'b1;
      pick = $urandom_range(9, 0);
      st.alloc_live = (pick < 7);
      st.alloc_reason = (pick < 7) ? RSN_NONE : (pick == 7) ? RSN_CLOSED_BANK :
          (pick == 8) ? RSN_DATA_CONFLICT : RSN_UNFRAMED;
      st.alloc_dir = int'(coin());
      st.alloc_bank = $urandom_range(BANKS - 1, 0);
      st.alloc_row = rand64();
      st.alloc_row_res = coin() ? R_KNOWN : R_UNKNOWN;
      st.alloc_col = $urandom_range((1 << COL_W) - 1, 0);
      st.alloc_bl = $urandom_range(4, 1);
      st.alloc_burst_res = (st.alloc_reason == RSN_UNFRAMED) ? R_UNKNOWN :
          (coin() ? R_KNOWN : R_CONFIG);
    end
    return st;
  endfunction

  initial begin
    int seed;
    stim_t st;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    checks = 0;
    errors = 0;
    cycle_no = 0;
    seq_next = 0;
    ts_model = 0;
    model_valid = 1'b0;
    r_valid = 1'b0;
    r_outcome = 0;
    r_reason = 0;
    r_dir = 0;
    r_bank = 0;
    r_row = 0;
    r_row_flag = 0;
    r_col = 0;
    r_bl = 0;
    r_burst_flag = 0;
    r_issue_ts = 0;
    r_end_ts = 0;
    rst_left = 0;
    stalled = 1'b0;
    cov_bypass_over_finished = 0;
    cov_hold = 0;
    cov_loads = 0;
    cov_missed_alone = 0;
    cov_missed_over_finished = 0;
    cov_missed_held = 0;
    cov_kept_over_now = 0;
    cov_kept_over_complete = 0;
    cov_kept_over_missed = 0;
    cov_kept_missed_first = 0;
    cov_kept_over_older_abandon = 0;
    cov_kept_several = 0;
    cov_latency = 0;
    ready_clean = 1'b0;
    for (int s = 0; s < PEND_DEPTH; s++) begin
      q_life[s] = L_FREE;
      q_reason[s] = 0;
      q_dir[s] = 0;
      q_bank[s] = 0;
      q_row[s] = 0;
      q_row_res[s] = 0;
      q_col[s] = 0;
      q_bl[s] = 0;
      q_burst_res[s] = 0;
      q_issue_ts[s] = 0;
      q_end_ts[s] = 0;
      q_seq[s] = 0;
      q_step2[s] = 1'b0;
    end
    // The directed cases use four slots; a smaller queue cannot run them.
    if (PEND_DEPTH < 4) begin
      $display("TEST FAILED: tb_dcm_report needs PEND_DEPTH >= 4");
      $fatal(1);
    end
    rst_n = 1'b0;
    ts_now = '0;
    m_txn_ready = 1'b0;
    slot_life_flat = '0;
    slot_reason_flat = '0;
    slot_dir = '0;
    slot_bank_flat = '0;
    slot_row_flat = '0;
    slot_row_res_flat = '0;
    slot_col_flat = '0;
    slot_bl_flat = '0;
    slot_burst_res_flat = '0;
    slot_issue_ts_flat = '0;
    slot_end_ts_flat = '0;
    slot_older_flat = '0;
    slot_complete = '0;
    slot_incomplete = '0;
    @(posedge clk);
    #1;
    monitor_reset(2);
    test_kept_before_bypass();
    test_age_order();
    test_backpressure();
    test_missed_beat();
    test_kept_first();
    test_kept_missed();
    test_kept_age();
    test_bypass_ready_high();

    $display("[tb_dcm_report] random phase, seed %0d, %0d cycles", seed, RANDOM_CYCLES);
    monitor_reset(2);
    ready_clean = 1'b1;
    for (int i = 0; i < RANDOM_CYCLES; i++) begin
      bit loadable;
      bit kept_loaded;
      bit lat_check;
      int now_slot;
      int lat_outcome;
      int lat_col;
      logic [TS_W-1:0] lat_issue_ts;
      logic [TS_W-1:0] lat_end_ts;
      st = random_stim();
      // Classified on the queue state at the start of the cycle.
      loadable = !st.rst && (!r_valid || st.ready);
      now_slot = (st.complete_slot >= 0) ? st.complete_slot : st.incomplete_slot;
      kept_loaded = loadable && oldest_kept() >= 0;
      // Counted only for slots kept by step 2, not for the command abandons
      // with reason DATA_INCOMPLETE that random_stim also draws.
      if (kept_loaded && q_step2[oldest_kept()]) begin
        if (now_slot >= 0) begin
          cov_kept_over_now++;
          if (st.complete_slot >= 0) cov_kept_over_complete++;
          else cov_kept_over_missed++;
          if (q_life[oldest_kept()] == L_ABANDONED) cov_kept_missed_first++;
        end
        if (oldest_finished() != oldest_kept()) cov_kept_over_older_abandon++;
        if (count_kept() >= 2) cov_kept_several++;
      end
      if (loadable && oldest_kept() < 0 && st.complete_slot >= 0 && oldest_finished() >= 0)
        cov_bypass_over_finished++;
      if (!st.rst && r_valid && !st.ready) cov_hold++;
      if (!st.rst && st.incomplete_slot >= 0) begin
        if (r_valid && !st.ready) cov_missed_held++;
        else if (oldest_kept() < 0 && oldest_finished() >= 0) cov_missed_over_finished++;
        else if (oldest_kept() < 0) cov_missed_alone++;
      end
      // Latency, from the specification's figure and the slot's own fields
      // rather than the selection model: with ready high since the last kept
      // slot was loaded, a transaction finishing now is released now and on
      // m_txn_* in the next cycle, stamped with this cycle.
      lat_check = !st.rst && st.ready && ready_clean && oldest_kept() < 0 && now_slot >= 0;
      lat_outcome = (st.complete_slot >= 0) ? 0 : 1;
      lat_col = (now_slot >= 0) ? q_col[now_slot] : 0;
      lat_issue_ts = (now_slot >= 0) ? TS_W'(q_issue_ts[now_slot]) : '0;
      lat_end_ts = TS_W'(ts_model);
      step(st);
      if (!st.rst && seen_load === 1'b1) cov_loads++;
      if (lat_check) begin
        cov_latency++;
        expect_eq("latency: released in its own cycle", 64'(seen_release),
                  64'(PEND_DEPTH'(1) << now_slot));
        expect_eq("latency: m_txn_valid in the next cycle", 64'(m_txn_valid), 64'd1);
        expect_eq("latency: m_txn_col", 64'(m_txn_col), 64'(lat_col));
        expect_eq("latency: m_txn_outcome", 64'(m_txn_outcome), 64'(lat_outcome));
        expect_eq("latency: m_txn_issue_ts", 64'(m_txn_issue_ts), 64'(lat_issue_ts));
        expect_eq("latency: m_txn_end_ts", 64'(m_txn_end_ts), 64'(lat_end_ts));
      end
      if (st.rst || kept_loaded) ready_clean = 1'b1;
      else if (!st.ready) ready_clean = 1'b0;
    end
    $display(
        "[tb_dcm_report] random coverage: loads=%0d holds=%0d bypass-over-finished=%0d missed-alone=%0d missed-over-finished=%0d missed-held=%0d",
        cov_loads, cov_hold, cov_bypass_over_finished, cov_missed_alone, cov_missed_over_finished,
        cov_missed_held);
    $display(
        "[tb_dcm_report] random coverage: kept-over-now=%0d (over a completion %0d, over a missed beat %0d, kept missed beat first %0d) kept-over-older-abandon=%0d several-kept=%0d latency-checked=%0d",
        cov_kept_over_now, cov_kept_over_complete, cov_kept_over_missed, cov_kept_missed_first,
        cov_kept_over_older_abandon, cov_kept_several, cov_latency);
    if (cov_loads == 0 || cov_hold == 0 || cov_bypass_over_finished == 0 ||
        cov_missed_alone == 0 || cov_missed_over_finished == 0 || cov_missed_held == 0) begin
      $display("TEST FAILED: tb_dcm_report random phase missed a case");
      $fatal(1);
    end
    if (cov_kept_over_now == 0 || cov_kept_over_complete == 0 || cov_kept_over_missed == 0 ||
        cov_kept_missed_first == 0 || cov_kept_over_older_abandon == 0 ||
        cov_kept_several == 0 || cov_latency == 0) begin
      $display("TEST FAILED: tb_dcm_report random phase missed a kept-slot case");
      $fatal(1);
    end
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED: tb_dcm_report checks=%0d", checks);
      $finish;
    end else begin
      $display("TEST FAILED: tb_dcm_report errors=%0d checks=%0d", errors, checks);
      $fatal(1);
    end
  end

endmodule
