// Unit bench for dcm_pend_queue: directed cases for the column-command
// classification and the per-slot priority, then a random phase with device
// and monitor resets, checked every cycle against a slot model of its own.
module tb_dcm_pend_queue #(
    parameter int PEND_DEPTH = 8,
    parameter int BANKS      = 16,
    parameter int ROW_W      = 16,
    parameter int COL_W      = 10,
    parameter int TS_W       = 16
);
  localparam int BA_W = $clog2(BANKS);
  localparam int OCC_W = $clog2(PEND_DEPTH + 1);
  localparam int RANDOM_CYCLES = 30000;
  localparam int WATCHDOG_CYCLES = 60000;
  localparam int MAX_REPORTED_ERRORS = 30;

  // Encodings, typed in from the specification's tables.
  localparam int K_DESELECT = 0;
  localparam int K_NOP = 1;
  localparam int K_ACTIVATE = 2;
  localparam int K_READ = 3;
  localparam int K_WRITE = 4;
  localparam int K_PRECHARGE = 5;
  localparam int K_PRECHARGE_ALL = 6;
  localparam int K_REFRESH = 7;
  localparam int K_MODE_WRITE = 8;
  localparam int K_RESERVED = 9;
  localparam int BANK_UNKNOWN = 0;
  localparam int BANK_CLOSED = 1;
  localparam int BANK_OPEN = 2;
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
  logic                             dev_reset;
  logic [                 TS_W-1:0] ts_now;
  logic [                      3:0] cmd_kind;
  logic [                 BA_W-1:0] cmd_bank;
  logic [                COL_W-1:0] cmd_col;
  logic [                      1:0] cmd_bank_state;
  logic [                ROW_W-1:0] cmd_bank_row;
  logic [                      1:0] mode_res;
  logic [                      2:0] mode_bl;
  logic [                      3:0] mode_rl;
  logic [                      3:0] mode_wl;
  logic [                BANKS-1:0] abandon_banks;
  logic [                      3:0] abandon_reason;
  logic [           PEND_DEPTH-1:0] slot_complete;
  logic [           PEND_DEPTH-1:0] slot_incomplete;
  logic                             col_overlap;
  logic [           PEND_DEPTH-1:0] slot_release;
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
  logic [           PEND_DEPTH-1:0] slot_live;
  logic [           PEND_DEPTH-1:0] alloc_live;
  logic [                      3:0] col_lat;
  logic [                      3:0] col_cycles;
  logic                             any_live_after_strobes;
  logic                             any_live_next;
  logic [                OCC_W-1:0] occupancy;
  logic                             overflow_evt;
  logic                             conflict_evt;
  logic                             incomplete_evt;
  logic [                 BA_W-1:0] incomplete_bank;

  dcm_pend_queue #(
      .PEND_DEPTH(PEND_DEPTH),
      .BANKS     (BANKS),
      .BA_W      (BA_W),
      .ROW_W     (ROW_W),
      .COL_W     (COL_W),
      .TS_W      (TS_W),
      .OCC_W     (OCC_W)
  ) dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .dev_reset             (dev_reset),
      .ts_now                (ts_now),
      .cmd_kind              (cmd_kind),
      .cmd_bank              (cmd_bank),
      .cmd_col               (cmd_col),
      .cmd_bank_state        (cmd_bank_state),
      .cmd_bank_row          (cmd_bank_row),
      .mode_res              (mode_res),
      .mode_bl               (mode_bl),
      .mode_rl               (mode_rl),
      .mode_wl               (mode_wl),
      .abandon_banks         (abandon_banks),
      .abandon_reason        (abandon_reason),
      .slot_complete         (slot_complete),
      .slot_incomplete       (slot_incomplete),
      .col_overlap           (col_overlap),
      .slot_release          (slot_release),
      .slot_life_flat        (slot_life_flat),
      .slot_reason_flat      (slot_reason_flat),
      .slot_dir              (slot_dir),
      .slot_bank_flat        (slot_bank_flat),
      .slot_row_flat         (slot_row_flat),
      .slot_row_res_flat     (slot_row_res_flat),
      .slot_col_flat         (slot_col_flat),
      .slot_bl_flat          (slot_bl_flat),
      .slot_burst_res_flat   (slot_burst_res_flat),
      .slot_issue_ts_flat    (slot_issue_ts_flat),
      .slot_end_ts_flat      (slot_end_ts_flat),
      .slot_older_flat       (slot_older_flat),
      .slot_live             (slot_live),
      .alloc_live            (alloc_live),
      .col_lat               (col_lat),
      .col_cycles            (col_cycles),
      .any_live_after_strobes(any_live_after_strobes),
      .any_live_next         (any_live_next),
      .occupancy             (occupancy),
      .overflow_evt          (overflow_evt),
      .conflict_evt          (conflict_evt),
      .incomplete_evt        (incomplete_evt),
      .incomplete_bank       (incomplete_bank)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ------------------------------------------------------- check bookkeeping
  int checks;
  int errors;
  int cycle_no;

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("TEST FAILED: tb_dcm_pend_queue watchdog expired after %0d cycles", WATCHDOG_CYCLES);
    $fatal(1);
  end

  task automatic expect_eq(input string what, input logic [63:0] got, input logic [63:0] want);
    checks++;
    if (got !== want) begin
      errors++;
      if (errors <= MAX_REPORTED_ERRORS)
        $display("ERROR cycle %0d: %s got 0x%0h expected 0x%0h", cycle_no, what, got, want);
    end
  endtask

  // ------------------------------------------------------------- slot model
  // State after the last edge, written from the "Pending queue" section.
  int m_life[PEND_DEPTH];
  int m_reason[PEND_DEPTH];
  int m_dir[PEND_DEPTH];
  int m_bank[PEND_DEPTH];
  longint m_row[PEND_DEPTH];
  int m_row_res[PEND_DEPTH];
  int m_col[PEND_DEPTH];
  int m_bl[PEND_DEPTH];
  int m_burst_res[PEND_DEPTH];
  longint m_issue_ts[PEND_DEPTH];
  longint m_end_ts[PEND_DEPTH];
  longint m_seq[PEND_DEPTH];
  // Window counters as the framer keeps them (cycles until the window and
  // until its last cycle), so that completion, missed beats and the overlap
  // verdict are driven as the framer would drive them.
  int m_start[PEND_DEPTH];
  int m_end[PEND_DEPTH];
  longint seq_next;
  longint ts_model;
  int mode_res_m;
  int mode_bl_m;
  int mode_rl_m;
  int mode_wl_m;
  bit model_valid;

  // Combinational outputs as sampled in the last cycle, for directed checks.
  logic [PEND_DEPTH-1:0] seen_alloc_live;
  logic seen_overflow;
  logic seen_conflict;
  logic seen_after_strobes;
  logic seen_live_next;
  logic seen_incomplete;
  logic [BA_W-1:0] seen_incomplete_bank;
  logic [PEND_DEPTH-1:0] seen_release;
  bit seen_bypass;
  bit seen_missed_release;
  longint seen_ts;

  typedef struct {
    bit rst;
    bit dev_reset;
    int kind;
    int bank;
    int col;
    int bstate;
    longint brow;
    logic [BANKS-1:0] abandon_banks;
    int abandon_reason;
    bit miss;
    bit can_load;
    logic [PEND_DEPTH-1:0] force_release;
    bit overlap_junk;
    // Mode in force from the next edge (the mode unit's registers).
    bit mode_change;
    int next_res;
    int next_bl;
    int next_rl;
    int next_wl;
  } stim_t;

  function automatic stim_t idle_stim();
    stim_t st;
    st.rst = 1'b0;
    st.dev_reset = 1'b0;
    st.kind = K_NOP;
    st.bank = 0;
    st.col = 0;
    st.bstate = BANK_OPEN;
    st.brow = 0;
    st.abandon_banks = '0;
    st.abandon_reason = RSN_NONE;
    st.miss = 1'b0;
    st.can_load = 1'b0;
    st.force_release = '0;
    st.overlap_junk = 1'b0;
    st.mode_change = 1'b0;
    st.next_res = R_UNKNOWN;
    st.next_bl = 0;
    st.next_rl = 0;
    st.next_wl = 0;
    return st;
  endfunction

  function automatic bit coin();
    return $urandom_range(1, 0) == 1;
  endfunction

  function automatic int lowest_free();
    for (int s = 0; s < PEND_DEPTH; s++) if (m_life[s] == L_FREE) return s;
    return -1;
  endfunction

  function automatic int count_live();
    int n = 0;
    for (int s = 0; s < PEND_DEPTH; s++) if (m_life[s] == L_LIVE) n++;
    return n;
  endfunction

  function automatic int count_used();
    int n = 0;
    for (int s = 0; s < PEND_DEPTH; s++) if (m_life[s] != L_FREE) n++;
    return n;
  endfunction

  function automatic int oldest_finished();
    int best = -1;
    for (int s = 0; s < PEND_DEPTH; s++)
    if (m_life[s] == L_DONE || m_life[s] == L_ABANDONED)
      if (best < 0 || m_seq[s] < m_seq[best]) best = s;
    return best;
  endfunction

  function automatic longint ts_mask(input longint value);
    return value & ((64'd1 << TS_W) - 1);
  endfunction

  // Registered outputs against the model, after the edge.
  task automatic check_registered();
    expect_eq("occupancy", 64'(occupancy), 64'(count_used()));
    for (int s = 0; s < PEND_DEPTH; s++) begin
      expect_eq($sformatf("slot %0d life", s), 64'(slot_life_flat[s*2+:2]), 64'(m_life[s]));
      expect_eq($sformatf("slot %0d slot_live", s), 64'(slot_live[s]), 64'(m_life[s] == L_LIVE));
      if (m_life[s] != L_FREE) begin
        expect_eq($sformatf("slot %0d dir", s), 64'(slot_dir[s]), 64'(m_dir[s]));
        expect_eq($sformatf("slot %0d bank", s), 64'(slot_bank_flat[s*BA_W+:BA_W]), 64'(m_bank[s]));
        expect_eq($sformatf("slot %0d row", s), 64'(slot_row_flat[s*ROW_W+:ROW_W]), 64'(m_row[s]));
        expect_eq($sformatf("slot %0d row flag", s), 64'(slot_row_res_flat[s*2+:2]),
                  64'(m_row_res[s]));
        expect_eq($sformatf("slot %0d col", s), 64'(slot_col_flat[s*COL_W+:COL_W]), 64'(m_col[s]));
        expect_eq($sformatf("slot %0d burst code", s), 64'(slot_bl_flat[s*3+:3]), 64'(m_bl[s]));
        expect_eq($sformatf("slot %0d burst flag", s), 64'(slot_burst_res_flat[s*2+:2]),
                  64'(m_burst_res[s]));
        expect_eq($sformatf("slot %0d issue ts", s), 64'(slot_issue_ts_flat[s*TS_W+:TS_W]),
                  64'(m_issue_ts[s]));
      end
      if (m_life[s] == L_ABANDONED)
        expect_eq($sformatf("slot %0d reason", s), 64'(slot_reason_flat[s*4+:4]), 64'(m_reason[s]));
      if (m_life[s] == L_DONE || m_life[s] == L_ABANDONED)
        expect_eq($sformatf("slot %0d end ts", s), 64'(slot_end_ts_flat[s*TS_W+:TS_W]),
                  64'(m_end_ts[s]));
      for (int j = 0; j < PEND_DEPTH; j++)
      if (j != s && m_life[s] != L_FREE && m_life[j] != L_FREE)
        expect_eq($sformatf("older[%0d][%0d]", s, j), 64'(slot_older_flat[s*PEND_DEPTH+j]),
                  64'(m_seq[j] < m_seq[s]));
    end
  endtask

  // One S1 cycle: entered 1 time unit after a rising edge, returns at the
  // same point of the next cycle. It runs in one process only (the cycle
  // engine below), so that the simulator builds its body once.
  task automatic do_cycle(input stim_t st);
    logic [PEND_DEPTH-1:0] complete_v;
    logic [PEND_DEPTH-1:0] incomplete_v;
    logic [PEND_DEPTH-1:0] release_v;
    logic [PEND_DEPTH-1:0] exp_alloc_live;
    bit col_cmd;
    bit mode_known;
    bit overlap;
    bit exp_overflow;
    bit exp_conflict;
    bit exp_after_strobes;
    bit exp_live_next;
    int cmd_dir;
    int lat;
    int cycles;
    int target;
    int klass;
    int oldest;
    int incomplete_slot;
    int bank;

    cycle_no++;
    bank = st.bank % BANKS;
    if (model_valid) check_registered();

    // The framer's verdict on this cycle's strobes: beat, last beat or miss.
    complete_v = '0;
    incomplete_v = '0;
    incomplete_slot = -1;
    if (!st.dev_reset)
      for (int s = 0; s < PEND_DEPTH; s++)
        if (m_life[s] == L_LIVE && m_start[s] == 0) begin
          if (st.miss) begin
            incomplete_v[s] = 1'b1;
            incomplete_slot = s;
          end else if (m_end[s] == 0) complete_v[s] = 1'b1;
        end

    // The report's choice: the slot finishing now first (its last beat,
    // else its missed beat), else the oldest finished one; nothing while the
    // output register is stalled.
    release_v = '0;
    if (st.force_release != '0) release_v = st.force_release;
    else if (st.can_load) begin
      oldest = oldest_finished();
      if (complete_v != '0) release_v = complete_v;
      else if (incomplete_v != '0) release_v = incomplete_v;
      else if (oldest >= 0) release_v[oldest] = 1'b1;
    end

    col_cmd = (st.kind == K_READ || st.kind == K_WRITE);
    cmd_dir = (st.kind == K_WRITE) ? 1 : 0;
    mode_known = (mode_res_m != R_UNKNOWN);
    lat = (cmd_dir == 1) ? mode_wl_m : mode_rl_m;
    cycles = mode_known ? (1 << (mode_bl_m - 1)) : 0;

    // The framer's overlap verdict against slots still LIVE after step 2.
    overlap = 1'b0;
    if (col_cmd && mode_known) begin
      for (int s = 0; s < PEND_DEPTH; s++)
      if (m_life[s] == L_LIVE && !complete_v[s] && !incomplete_v[s])
        if (lat <= m_end[s] && m_start[s] <= lat + cycles - 1) overlap = 1'b1;
    end else if (!col_cmd) overlap = st.overlap_junk;

    rst_n = !st.rst;
    dev_reset = st.dev_reset;
    ts_now = TS_W'(ts_model);
    cmd_kind = 4'(st.kind);
    cmd_bank = BA_W'(st.bank);
    cmd_col = COL_W'(st.col);
    cmd_bank_state = 2'(st.bstate);
    cmd_bank_row = ROW_W'(st.brow);
    mode_res = 2'(mode_res_m);
    mode_bl = 3'(mode_bl_m);
    mode_rl = 4'(mode_rl_m);
    mode_wl = 4'(mode_wl_m);
    abandon_banks = st.abandon_banks;
    abandon_reason = 4'(st.abandon_reason);
    slot_complete = complete_v;
    slot_incomplete = incomplete_v;
    col_overlap = overlap;
    slot_release = release_v;

    #6;

    // Classification of this cycle's column command, first match wins.
    target = lowest_free();
    klass  = -1;
    if (col_cmd && target >= 0) begin
      if (st.bstate == BANK_CLOSED) klass = RSN_CLOSED_BANK;
      else if (!mode_known) klass = RSN_UNFRAMED;
      else if (overlap) klass = RSN_DATA_CONFLICT;
      else klass = RSN_NONE;
    end
    exp_overflow   = col_cmd && (target < 0);
    exp_conflict   = col_cmd && st.bstate != BANK_CLOSED && mode_known && overlap;
    exp_alloc_live = '0;
    if (klass == RSN_NONE) exp_alloc_live[target] = 1'b1;
    exp_after_strobes = 1'b0;
    exp_live_next = (klass == RSN_NONE);
    if (!st.dev_reset)
      for (int s = 0; s < PEND_DEPTH; s++)
        if (m_life[s] == L_LIVE && !complete_v[s] && !incomplete_v[s]) begin
          exp_after_strobes = 1'b1;
          if (!st.abandon_banks[m_bank[s]]) exp_live_next = 1'b1;
        end

    seen_alloc_live = alloc_live;
    seen_overflow = overflow_evt;
    seen_conflict = conflict_evt;
    seen_after_strobes = any_live_after_strobes;
    seen_live_next = any_live_next;
    seen_incomplete = incomplete_evt;
    seen_incomplete_bank = incomplete_bank;
    seen_release = release_v;
    seen_bypass = ((release_v & complete_v) != '0);
    seen_missed_release = ((release_v & incomplete_v) != '0);
    seen_ts = ts_model;

    if (model_valid && !st.rst) begin
      expect_eq("alloc_live", 64'(alloc_live), 64'(exp_alloc_live));
      expect_eq("overflow_evt", 64'(overflow_evt), 64'(exp_overflow));
      expect_eq("conflict_evt", 64'(conflict_evt), 64'(exp_conflict));
      expect_eq("any_live_after_strobes", 64'(any_live_after_strobes), 64'(exp_after_strobes));
      expect_eq("any_live_next", 64'(any_live_next), 64'(exp_live_next));
      expect_eq("incomplete_evt", 64'(incomplete_evt), 64'(incomplete_slot >= 0));
      if (incomplete_slot >= 0)
        expect_eq("incomplete_bank", 64'(incomplete_bank), 64'(m_bank[incomplete_slot]));
      if (col_cmd && mode_known) begin
        expect_eq("col_lat", 64'(col_lat), 64'(lat));
        expect_eq("col_cycles", 64'(col_cycles), 64'(cycles));
      end
    end

    // Next state, per slot in the specification's order.
    if (st.rst) begin
      for (int s = 0; s < PEND_DEPTH; s++) m_life[s] = L_FREE;
      ts_model = 0;
      model_valid = 1'b1;
    end else begin
      for (int s = 0; s < PEND_DEPTH; s++) begin
        if (release_v[s]) m_life[s] = L_FREE;
        else if (st.dev_reset && m_life[s] == L_LIVE) begin
          m_life[s]   = L_ABANDONED;
          m_reason[s] = RSN_DEVICE_RESET;
          m_end_ts[s] = ts_model;
        end else if (complete_v[s]) begin
          m_life[s]   = L_DONE;
          m_end_ts[s] = ts_model;
        end else if (incomplete_v[s]) begin
          m_life[s]   = L_ABANDONED;
          m_reason[s] = RSN_DATA_INCOMPLETE;
          m_end_ts[s] = ts_model;
        end else if (m_life[s] == L_LIVE && st.abandon_banks[m_bank[s]]) begin
          m_life[s]   = L_ABANDONED;
          m_reason[s] = st.abandon_reason;
          m_end_ts[s] = ts_model;
        end
        if (m_start[s] > 0) m_start[s]--;
        m_end[s]--;
      end
      if (klass >= 0) begin
        m_life[target] = (klass == RSN_NONE) ? L_LIVE : L_ABANDONED;
        m_reason[target] = klass;
        m_dir[target] = cmd_dir;
        m_bank[target] = bank;
        m_col[target] = st.col & ((1 << COL_W) - 1);
        m_row[target] = (st.bstate == BANK_OPEN) ? (st.brow & ((64'd1 << ROW_W) - 1)) : 0;
        m_row_res[target] = (st.bstate == BANK_OPEN) ? R_KNOWN : R_UNKNOWN;
        m_bl[target] = mode_known ? mode_bl_m : 0;
        m_burst_res[target] = mode_res_m;
        m_issue_ts[target] = ts_model;
        m_end_ts[target] = ts_model;
        m_seq[target] = seq_next++;
        m_start[target] = lat - 1;
        m_end[target] = lat + cycles - 2;
      end
      ts_model = ts_mask(ts_model + 1);
    end
    if (st.mode_change) begin
      mode_res_m = st.next_res;
      mode_bl_m  = (st.next_res == R_UNKNOWN) ? 0 : st.next_bl;
      mode_rl_m  = (st.next_res == R_UNKNOWN) ? 0 : st.next_rl;
      mode_wl_m  = (st.next_res == R_UNKNOWN) ? 0 : st.next_wl;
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
  task automatic set_mode(input stim_t base, input int res, input int bl, input int rl,
                          input int wl);
    stim_t st = base;
    st.mode_change = 1'b1;
    st.next_res = res;
    st.next_bl = bl;
    st.next_rl = rl;
    st.next_wl = wl;
    step(st);
  endtask

  task automatic monitor_reset(input int cycles);
    stim_t st = idle_stim();
    st.rst = 1'b1;
    st.mode_change = 1'b1;
    st.next_res = R_UNKNOWN;
    for (int i = 0; i < cycles; i++) step(st);
  endtask

  function automatic stim_t col_stim(input int kind, input int bank, input int col,
                                     input int bstate, input longint brow);
    stim_t st = idle_stim();
    st.kind = kind;
    st.bank = bank;
    st.col = col;
    st.bstate = bstate;
    st.brow = brow;
    return st;
  endfunction

  function automatic stim_t precharge_stim(input int bank);
    stim_t st = idle_stim();
    st.kind = K_PRECHARGE;
    st.bank = bank;
    st.abandon_banks = '0;
    st.abandon_banks[bank] = 1'b1;
    st.abandon_reason = RSN_PRECHARGE;
    return st;
  endfunction

  // Idle cycles with the report loading, until every slot is FREE.
  task automatic drain();
    stim_t st = idle_stim();
    st.can_load = 1'b1;
    for (int i = 0; i < 64 && count_used() > 0; i++) step(st);
    expect_eq("queue drained", 64'(count_used()), 64'd0);
  endtask

  task automatic expect_life(input int slot, input int life, input int reason);
    expect_eq($sformatf("directed slot %0d life", slot), 64'(slot_life_flat[slot*2+:2]), 64'(life));
    if (life == L_ABANDONED)
      expect_eq($sformatf("directed slot %0d reason", slot), 64'(slot_reason_flat[slot*4+:4]),
                64'(reason));
  endtask

  // ------------------------------------------------------------ directed tests
  task automatic test_allocation_order();
    stim_t st;
    $display("[tb_dcm_pend_queue] allocation order and age matrix");
    // One-cycle data phases, latency 4: back-to-back commands never overlap.
    set_mode(idle_stim(), R_KNOWN, 1, 4, 4);
    for (int i = 0; i < 3; i++) begin
      step(col_stim(K_READ, i, 16 + i, BANK_OPEN, 64'h100 + 64'(i)));
      expect_eq("directed alloc_live lowest free", 64'(seen_alloc_live), 64'(1) << i);
      expect_life(i, L_LIVE, RSN_NONE);
    end
    expect_eq("directed older[1][0]", 64'(slot_older_flat[1*PEND_DEPTH+0]), 64'd1);
    expect_eq("directed older[0][1]", 64'(slot_older_flat[0*PEND_DEPTH+1]), 64'd0);
    expect_eq("directed older[2][1]", 64'(slot_older_flat[2*PEND_DEPTH+1]), 64'd1);
    // Let all three complete with the report stalled: DONE, in flight order.
    for (int i = 0; i < 6; i++) step(idle_stim());
    for (int i = 0; i < 3; i++) expect_life(i, L_DONE, RSN_NONE);
    // Release slot 1: the next command takes slot 1, the lowest FREE, even
    // though higher slots are FREE too, and it is the youngest.
    st = idle_stim();
    st.force_release = 'b010;
    step(st);
    expect_life(1, L_FREE, RSN_NONE);
    step(col_stim(K_WRITE, 5, 33, BANK_OPEN, 64'h55));
    expect_eq("directed alloc_live reuse", 64'(seen_alloc_live), 64'b010);
    expect_eq("directed older[1][0] after reuse", 64'(slot_older_flat[1*PEND_DEPTH+0]), 64'd1);
    expect_eq("directed older[1][2] after reuse", 64'(slot_older_flat[1*PEND_DEPTH+2]), 64'd1);
    expect_eq("directed older[2][1] after reuse", 64'(slot_older_flat[2*PEND_DEPTH+1]), 64'd0);
    // A slot released in a cycle is FREE only from the next: release slot 0
    // and issue in the same cycle, the command takes slot 3 (or overflows).
    st = col_stim(K_READ, 2, 7, BANK_OPEN, 64'h22);
    st.force_release = 'b001;
    step(st);
    if (PEND_DEPTH > 3)
      expect_eq("directed alloc not released slot", 64'(seen_alloc_live), 64'b1000);
    drain();
  endtask

  task automatic test_classification();
    stim_t st;
    int slot;
    $display("[tb_dcm_pend_queue] classification rows and snapshot fields");
    // Two-cycle data phases, read latency 6, write latency 9.
    // Row 5 on an OPEN bank: row KNOWN, burst from the KNOWN mode; window
    // at +6..+7.
    set_mode(idle_stim(), R_KNOWN, 2, 6, 9);
    step(col_stim(K_READ, 3, 9, BANK_OPEN, 64'hBEEF));
    expect_life(0, L_LIVE, RSN_NONE);
    expect_eq("directed row KNOWN", 64'(slot_row_flat[0+:ROW_W]), 64'(ROW_W'(64'hBEEF)));
    expect_eq("directed row flag KNOWN", 64'(slot_row_res_flat[0+:2]), 64'(R_KNOWN));
    expect_eq("directed burst code", 64'(slot_bl_flat[0+:3]), 64'd2);
    expect_eq("directed burst flag KNOWN", 64'(slot_burst_res_flat[0+:2]), 64'(R_KNOWN));
    // Row 5 on an UNKNOWN bank: a stale row on the lookup is not taken;
    // window at +9..+10 from here, clear of the READ's.
    step(col_stim(K_WRITE, 4, 10, BANK_UNKNOWN, 64'h1357));
    expect_life(1, L_LIVE, RSN_NONE);
    expect_eq("directed row 0 when UNKNOWN", 64'(slot_row_flat[ROW_W+:ROW_W]), 64'd0);
    expect_eq("directed row flag UNKNOWN", 64'(slot_row_res_flat[2+:2]), 64'(R_UNKNOWN));
    // Row 2: CLOSED bank, abandoned at once with end stamp = issue stamp.
    step(col_stim(K_READ, 6, 11, BANK_CLOSED, 64'h2468));
    expect_life(2, L_ABANDONED, RSN_CLOSED_BANK);
    expect_eq("directed CLOSED row 0", 64'(slot_row_flat[2*ROW_W+:ROW_W]), 64'd0);
    expect_eq("directed CLOSED end ts", 64'(slot_end_ts_flat[2*TS_W+:TS_W]), 64'(seen_ts));
    expect_eq("directed CLOSED issue ts", 64'(slot_issue_ts_flat[2*TS_W+:TS_W]), 64'(seen_ts));
    // Row 4: a READ whose window shares its last cycle with the WRITE's
    // first: DATA_CONFLICT and the conflict event.
    step(col_stim(K_READ, 7, 12, BANK_OPEN, 64'h77));
    expect_eq("directed conflict_evt", 64'(seen_conflict), 64'd1);
    expect_life(3, L_ABANDONED, RSN_DATA_CONFLICT);
    // Row 2 wins over row 4: CLOSED bank with an overlapping window.
    step(col_stim(K_READ, 8, 13, BANK_CLOSED, 64'h88));
    expect_eq("directed no conflict when CLOSED", 64'(seen_conflict), 64'd0);
    drain();
    // Row 3: mode UNKNOWN, burst code 0 and flag UNKNOWN, row still KNOWN.
    set_mode(idle_stim(), R_UNKNOWN, 0, 0, 0);
    step(col_stim(K_WRITE, 1, 14, BANK_OPEN, 64'h4321));
    expect_life(0, L_ABANDONED, RSN_UNFRAMED);
    expect_eq("directed UNFRAMED burst code", 64'(slot_bl_flat[0+:3]), 64'd0);
    expect_eq("directed UNFRAMED burst flag", 64'(slot_burst_res_flat[0+:2]), 64'(R_UNKNOWN));
    expect_eq("directed UNFRAMED row flag", 64'(slot_row_res_flat[0+:2]), 64'(R_KNOWN));
    // Row 2 wins over row 3.
    step(col_stim(K_READ, 2, 15, BANK_CLOSED, 64'h1));
    expect_life(1, L_ABANDONED, RSN_CLOSED_BANK);
    drain();
    // CONFIG mode: the burst flag is CONFIG.
    set_mode(idle_stim(), R_CONFIG, 4, 2, 9);
    step(col_stim(K_WRITE, 0, 1, BANK_OPEN, 64'h9));
    expect_eq("directed CONFIG burst flag", 64'(slot_burst_res_flat[0+:2]), 64'(R_CONFIG));
    expect_eq("directed CONFIG burst code", 64'(slot_bl_flat[0+:3]), 64'd4);
    drain();

    // Row 1: fill to PEND_DEPTH with one-cycle READs at latency 15 (they
    // never overlap), then one more: dropped, occupancy and slots unchanged.
    // A WRITE at latency 14 right after the fill lands on the last READ's
    // window: overflow and conflict both.
    set_mode(idle_stim(), R_KNOWN, 1, 15, 14);
    for (int i = 0; i < PEND_DEPTH; i++) step(col_stim(K_READ, i, i, BANK_OPEN, 64'(i)));
    expect_eq("directed full occupancy", 64'(occupancy), 64'(PEND_DEPTH));
    step(col_stim(K_WRITE, 2, 98, BANK_OPEN, 64'h6));
    expect_eq("directed overflow with overlap", 64'(seen_overflow), 64'd1);
    expect_eq("directed conflict with no free slot", 64'(seen_conflict), 64'd1);
    expect_eq("directed overflow alloc_live", 64'(seen_alloc_live), 64'd0);
    expect_eq("directed occupancy after drop", 64'(occupancy), 64'(PEND_DEPTH));
    step(col_stim(K_READ, 1, 99, BANK_OPEN, 64'h5));
    expect_eq("directed overflow_evt", 64'(seen_overflow), 64'd1);
    expect_eq("directed no conflict clear window", 64'(seen_conflict), 64'd0);
    expect_eq("directed occupancy after second drop", 64'(occupancy), 64'(PEND_DEPTH));
    // Row 1 on a CLOSED bank: overflow only.
    step(col_stim(K_WRITE, 2, 97, BANK_CLOSED, 64'h6));
    expect_eq("directed overflow CLOSED", 64'(seen_overflow), 64'd1);
    expect_eq("directed no conflict CLOSED full", 64'(seen_conflict), 64'd0);
    drain();
    // A full queue whose oldest slot is released in this very cycle still
    // drops the command: only slots FREE at the start of the cycle count.
    set_mode(idle_stim(), R_UNKNOWN, 0, 0, 0);
    for (int i = 0; i < PEND_DEPTH; i++) step(col_stim(K_WRITE, 0, i, BANK_OPEN, 0));
    st = col_stim(K_READ, 3, 3, BANK_OPEN, 0);
    st.can_load = 1'b1;
    step(st);
    expect_eq("directed release and drop", 64'(seen_overflow), 64'd1);
    expect_eq("directed release happened", 64'(seen_release), 64'd1);
    slot = lowest_free();
    expect_eq("directed slot 0 free after release", 64'(slot), 64'd0);
    step(col_stim(K_READ, 3, 3, BANK_OPEN, 0));
    expect_eq("directed reuse after release", 64'(seen_overflow), 64'd0);
    drain();
  endtask

  task automatic test_priority();
    stim_t st;
    $display("[tb_dcm_pend_queue] per-slot priority");
    // Latency 3, one data cycle.
    set_mode(idle_stim(), R_KNOWN, 1, 3, 3);
    // Complete and captured in the same cycle: FREE (the report bypass).
    step(col_stim(K_READ, 1, 1, BANK_OPEN, 1));
    step(idle_stim());
    step(idle_stim());
    st = idle_stim();
    st.can_load = 1'b1;
    step(st);
    expect_eq("directed bypass release", 64'(seen_release), 64'd1);
    expect_life(0, L_FREE, RSN_NONE);
    // Last beat in the cycle of a PRECHARGE of its bank: complete wins.
    step(col_stim(K_WRITE, 2, 2, BANK_OPEN, 2));
    step(idle_stim());
    step(idle_stim());
    step(precharge_stim(2));
    expect_life(0, L_DONE, RSN_NONE);
    drain();
    // Missed beat in the cycle of a PRECHARGE of its bank: DATA_INCOMPLETE.
    step(col_stim(K_READ, 4, 4, BANK_OPEN, 4));
    step(idle_stim());
    step(idle_stim());
    st = precharge_stim(4);
    st.miss = 1'b1;
    step(st);
    expect_eq("directed incomplete_evt", 64'(seen_incomplete), 64'd1);
    expect_eq("directed incomplete_bank", 64'(seen_incomplete_bank), 64'd4);
    expect_life(0, L_ABANDONED, RSN_DATA_INCOMPLETE);
    drain();
    // Missed beat and captured by the report in the same cycle (the report
    // loads a missed beat at once): FREE next cycle, and occupancy counts
    // only the finished slot left beside it. Slot 1 is finished at once
    // (CLOSED bank) and stays, the report being stalled.
    step(col_stim(K_READ, 4, 5, BANK_OPEN, 4));
    step(col_stim(K_READ, 5, 6, BANK_CLOSED, 0));
    step(idle_stim());
    expect_eq("directed occupancy before the missed beat", 64'(occupancy), 64'd2);
    st = idle_stim();
    st.miss = 1'b1;
    st.force_release = 'b001;
    step(st);
    expect_eq("directed missed beat released, incomplete_evt", 64'(seen_incomplete), 64'd1);
    expect_eq("directed missed beat released, incomplete_bank", 64'(seen_incomplete_bank), 64'd4);
    expect_life(0, L_FREE, RSN_NONE);
    expect_life(1, L_ABANDONED, RSN_CLOSED_BANK);
    expect_eq("directed occupancy after the missed beat release", 64'(occupancy), 64'd1);
    expect_eq("directed slot_live after the missed beat release", 64'(slot_live), 64'd0);
    // The freed slot is the lowest FREE one again.
    step(col_stim(K_WRITE, 6, 7, BANK_OPEN, 6));
    expect_eq("directed reuse of the missed beat's slot", 64'(seen_alloc_live), 64'b001);
    expect_eq("directed occupancy after reuse", 64'(occupancy), 64'd2);
    drain();
    // PRECHARGE abandons only LIVE slots of its bank; finished slots on that
    // bank keep their life and reason. Latency 8 keeps the windows away.
    set_mode(idle_stim(), R_KNOWN, 1, 8, 8);
    step(col_stim(K_READ, 5, 1, BANK_CLOSED, 0));
    step(col_stim(K_READ, 5, 2, BANK_OPEN, 9));
    step(col_stim(K_WRITE, 6, 3, BANK_OPEN, 9));
    step(precharge_stim(5));
    expect_life(0, L_ABANDONED, RSN_CLOSED_BANK);
    expect_life(1, L_ABANDONED, RSN_PRECHARGE);
    expect_life(2, L_LIVE, RSN_NONE);
    expect_eq("directed precharge end ts", 64'(slot_end_ts_flat[1*TS_W+:TS_W]), 64'(seen_ts));
    // Device reset: the LIVE slot abandons (DEVICE_RESET); the report may
    // still capture a finished slot in that cycle.
    st = idle_stim();
    st.dev_reset = 1'b1;
    st.kind = K_DESELECT;
    st.force_release = 'b001;
    st.mode_change = 1'b1;
    st.next_res = R_CONFIG;
    st.next_bl = 1;
    st.next_rl = 8;
    st.next_wl = 8;
    step(st);
    expect_life(0, L_FREE, RSN_NONE);
    expect_life(1, L_ABANDONED, RSN_PRECHARGE);
    expect_life(2, L_ABANDONED, RSN_DEVICE_RESET);
    expect_eq("directed no live under device reset", 64'(seen_after_strobes), 64'd0);
    drain();
    // REFRESH with open banks: a subset mask, reason ILLEGAL_CMD.
    step(col_stim(K_READ, 1, 1, BANK_OPEN, 1));
    step(col_stim(K_READ, 2, 2, BANK_OPEN, 2));
    st = idle_stim();
    st.kind = K_REFRESH;
    st.abandon_banks = '0;
    st.abandon_banks[2] = 1'b1;
    st.abandon_reason = RSN_ILLEGAL_CMD;
    step(st);
    expect_life(0, L_LIVE, RSN_NONE);
    expect_life(1, L_ABANDONED, RSN_ILLEGAL_CMD);
    // PRECHARGE_ALL: everything LIVE goes.
    st = idle_stim();
    st.kind = K_PRECHARGE_ALL;
    st.abandon_banks = '1;
    st.abandon_reason = RSN_PRECHARGE_ALL;
    step(st);
    expect_life(0, L_ABANDONED, RSN_PRECHARGE_ALL);
    drain();
    // Monitor reset in the middle of traffic: every slot FREE.
    step(col_stim(K_READ, 1, 1, BANK_OPEN, 1));
    step(col_stim(K_READ, 2, 1, BANK_CLOSED, 1));
    monitor_reset(1);
    expect_eq("directed occupancy after reset", 64'(occupancy), 64'd0);
    expect_eq("directed slot_live after reset", 64'(slot_live), 64'd0);
  endtask

  task automatic test_live_flags();
    stim_t st;
    $display("[tb_dcm_pend_queue] any_live_after_strobes, any_live_next");
    set_mode(idle_stim(), R_KNOWN, 2, 2, 2);
    // No LIVE slot, allocation LIVE: after strobes 0, next 1.
    step(col_stim(K_READ, 3, 0, BANK_OPEN, 0));
    expect_eq("directed after_strobes before alloc", 64'(seen_after_strobes), 64'd0);
    expect_eq("directed live_next on alloc", 64'(seen_live_next), 64'd1);
    // Window at +2 for 2 cycles: first beat, then PRECHARGE of its bank at
    // the first beat: still LIVE after strobes, not after the command.
    step(idle_stim());
    expect_eq("directed after_strobes waiting", 64'(seen_after_strobes), 64'd1);
    step(precharge_stim(3));
    expect_eq("directed after_strobes beat", 64'(seen_after_strobes), 64'd1);
    expect_eq("directed live_next precharge", 64'(seen_live_next), 64'd0);
    drain();
    // The only LIVE slot completes: neither flag.
    step(col_stim(K_WRITE, 3, 0, BANK_OPEN, 0));
    step(idle_stim());
    step(idle_stim());
    step(idle_stim());
    expect_eq("directed after_strobes on last beat", 64'(seen_after_strobes), 64'd0);
    expect_eq("directed live_next on last beat", 64'(seen_live_next), 64'd0);
    // The only LIVE slot misses its first beat: neither flag.
    step(col_stim(K_WRITE, 9, 0, BANK_OPEN, 0));
    step(idle_stim());
    st = idle_stim();
    st.miss = 1'b1;
    step(st);
    expect_eq("directed after_strobes on miss", 64'(seen_after_strobes), 64'd0);
    expect_eq("directed incomplete bank 9", 64'(seen_incomplete_bank), 64'(9 % BANKS));
    drain();
  endtask

  // ------------------------------------------------------------- random phase
  int dev_reset_left;
  int rst_left;
  bit stalled;

  function automatic stim_t random_stim();
    stim_t st = idle_stim();
    int pick;
    bit any_live = (count_live() > 0);
    if (rst_left == 0 && $urandom_range(2999, 0) == 0) rst_left = $urandom_range(3, 1);
    if (rst_left > 0) begin
      rst_left--;
      st.rst = 1'b1;
    end
    if (dev_reset_left == 0 && $urandom_range(299, 0) == 0) dev_reset_left = $urandom_range(3, 1);
    if ($urandom_range(49, 0) == 0) stalled = !stalled;
    st.can_load = stalled ? ($urandom_range(9, 0) == 0) : ($urandom_range(9, 0) != 0);
    st.miss = ($urandom_range(19, 0) == 0);
    st.overlap_junk = coin();
    st.bank = $urandom_range(BANKS - 1, 0);
    st.col = $urandom_range((1 << COL_W) - 1, 0);
    st.brow = 64'($urandom_range((1 << ROW_W) - 1, 0));
    pick = $urandom_range(9, 0);
    st.bstate = (pick < 6) ? BANK_OPEN : (pick < 8 ? BANK_UNKNOWN : BANK_CLOSED);
    st.abandon_reason = $urandom_range(15, 0);
    st.abandon_banks = BANKS'($urandom());
    if (dev_reset_left > 0) begin
      // The decoder shows DESELECT and the tracker abandons nothing.
      dev_reset_left--;
      st.dev_reset = 1'b1;
      st.kind = K_DESELECT;
      st.abandon_banks = '0;
      // A device reset takes the accepted configuration word: CONFIG with
      // legal fields, or UNKNOWN.
      if (coin()) begin
        st.mode_change = 1'b1;
        st.next_res = coin() ? R_CONFIG : R_UNKNOWN;
        st.next_bl = $urandom_range(4, 1);
        st.next_rl = $urandom_range(15, 2);
        st.next_wl = $urandom_range(15, 1);
      end
    end else begin
      pick = $urandom_range(99, 0);
      if (pick < 46) st.kind = coin() ? K_WRITE : K_READ;
      else if (pick < 56) st.kind = K_ACTIVATE;
      else if (pick < 64) st.kind = K_PRECHARGE;
      else if (pick < 65) st.kind = K_PRECHARGE_ALL;
      else if (pick < 68) st.kind = K_REFRESH;
      else if (pick < 71) st.kind = K_MODE_WRITE;
      else if (pick < 72) st.kind = K_RESERVED;
      else st.kind = coin() ? K_NOP : K_DESELECT;
      case (st.kind)
        K_ACTIVATE: begin
          // Illegal when the bank is OPEN: that bank's LIVE slots go.
          st.abandon_banks = '0;
          if (coin()) st.abandon_banks[st.bank] = 1'b1;
          st.abandon_reason = RSN_ILLEGAL_CMD;
        end
        K_PRECHARGE: begin
          st.abandon_banks = '0;
          st.abandon_banks[st.bank] = 1'b1;
          st.abandon_reason = RSN_PRECHARGE;
        end
        K_PRECHARGE_ALL: begin
          st.abandon_banks  = '1;
          st.abandon_reason = RSN_PRECHARGE_ALL;
        end
        K_REFRESH: st.abandon_reason = RSN_ILLEGAL_CMD;
        K_RESERVED: begin
          st.abandon_banks  = '1;
          st.abandon_reason = RSN_ILLEGAL_CMD;
        end
        K_MODE_WRITE: begin
          st.mode_change = 1'b1;
          st.next_bl = $urandom_range(4, 1);
          st.next_rl = $urandom_range(15, 2);
          st.next_wl = $urandom_range(15, 1);
          if (any_live || $urandom_range(3, 0) == 0) begin
            st.abandon_banks = '1;
            st.abandon_reason = RSN_ILLEGAL_CMD;
            st.next_res = R_UNKNOWN;
          end else begin
            st.abandon_banks = '0;
            st.next_res = R_KNOWN;
          end
        end
        K_READ, K_WRITE: st.abandon_banks = '0;
        default: begin
          st.abandon_banks = '0;
          // A pending configuration word applies once nothing is LIVE.
          if (!any_live && $urandom_range(19, 0) == 0) begin
            st.mode_change = 1'b1;
            st.next_res = ($urandom_range(3, 0) == 0) ? R_UNKNOWN : R_CONFIG;
            st.next_bl = $urandom_range(4, 1);
            st.next_rl = $urandom_range(15, 2);
            st.next_wl = $urandom_range(15, 1);
          end
        end
      endcase
    end
    // A monitor reset leaves the mode UNKNOWN until the pins are taken.
    if (st.rst) begin
      st.mode_change = 1'b1;
      st.next_res = R_UNKNOWN;
    end
    return st;
  endfunction

  // Coverage counters of the random phase, printed so a run shows it reached
  // the interesting cases.
  int cov_overflow;
  int cov_conflict;
  int cov_bypass;
  int cov_missed_release;
  int cov_incomplete;
  int cov_full;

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
    mode_res_m = R_UNKNOWN;
    mode_bl_m = 0;
    mode_rl_m = 0;
    mode_wl_m = 0;
    model_valid = 1'b0;
    dev_reset_left = 0;
    rst_left = 0;
    stalled = 1'b0;
    cov_overflow = 0;
    cov_conflict = 0;
    cov_bypass = 0;
    cov_missed_release = 0;
    cov_incomplete = 0;
    cov_full = 0;
    // The directed cases use four slots; a smaller queue cannot run them.
    if (PEND_DEPTH < 4) begin
      $display("TEST FAILED: tb_dcm_pend_queue needs PEND_DEPTH >= 4");
      $fatal(1);
    end
    for (int s = 0; s < PEND_DEPTH; s++) begin
      m_life[s] = L_FREE;
      m_reason[s] = 0;
      m_dir[s] = 0;
      m_bank[s] = 0;
      m_row[s] = 0;
      m_row_res[s] = 0;
      m_col[s] = 0;
      m_bl[s] = 0;
      m_burst_res[s] = 0;
      m_issue_ts[s] = 0;
      m_end_ts[s] = 0;
      m_seq[s] = 0;
      m_start[s] = 0;
      m_end[s] = 0;
    end
    rst_n = 1'b0;
    dev_reset = 1'b0;
    ts_now = '0;
    cmd_kind = 4'(K_NOP);
    cmd_bank = '0;
    cmd_col = '0;
    cmd_bank_state = '0;
    cmd_bank_row = '0;
    mode_res = '0;
    mode_bl = '0;
    mode_rl = '0;
    mode_wl = '0;
    abandon_banks = '0;
    abandon_reason = '0;
    slot_complete = '0;
    slot_incomplete = '0;
    col_overlap = 1'b0;
    slot_release = '0;
    @(posedge clk);
    #1;
    monitor_reset(3);
    test_allocation_order();
    test_classification();
    test_priority();
    test_live_flags();

    $display("[tb_dcm_pend_queue] random phase, seed %0d, %0d cycles", seed, RANDOM_CYCLES);
    monitor_reset(2);
    for (int i = 0; i < RANDOM_CYCLES; i++) begin
      st = random_stim();
      step(st);
      if (!st.rst) begin
        if (seen_overflow === 1'b1) cov_overflow++;
        if (seen_conflict === 1'b1) cov_conflict++;
        if (seen_incomplete === 1'b1) cov_incomplete++;
        if (count_used() == PEND_DEPTH) cov_full++;
        if (seen_bypass) cov_bypass++;
        if (seen_missed_release) cov_missed_release++;
      end
    end
    $display(
        "[tb_dcm_pend_queue] random coverage: overflow=%0d conflict=%0d incomplete=%0d full=%0d bypass=%0d missed-release=%0d",
        cov_overflow, cov_conflict, cov_incomplete, cov_full, cov_bypass, cov_missed_release);
    if (cov_overflow == 0 || cov_conflict == 0 || cov_incomplete == 0 || cov_bypass == 0 ||
        cov_missed_release == 0) begin
      $display("TEST FAILED: tb_dcm_pend_queue random phase missed a case");
      $fatal(1);
    end
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED: tb_dcm_pend_queue checks=%0d", checks);
      $finish;
    end else begin
      $display("TEST FAILED: tb_dcm_pend_queue errors=%0d checks=%0d", errors, checks);
      $fatal(1);
    end
  end

endmodule
