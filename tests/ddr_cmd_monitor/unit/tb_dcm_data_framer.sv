// Unit bench for dcm_data_framer: windows for every latency and data phase,
// beats, missed beats, orphan and unjudged strobes, the blind interval and the
// overlap verdict, checked every cycle against a window model of its own.
module tb_dcm_data_framer #(
    parameter int PEND_DEPTH = 8
);
  localparam int RANDOM_CYCLES = 30000;
  localparam int WATCHDOG_CYCLES = 60000;
  localparam int MAX_REPORTED_ERRORS = 30;
  // Longest latency (15) plus longest data phase (8).
  localparam int BLIND_LOAD = 23;

  // Encodings, typed in from the specification's tables.
  localparam int R_UNKNOWN = 0;
  localparam int R_KNOWN = 1;
  localparam int R_CONFIG = 2;
  localparam int DIR_READ = 0;
  localparam int DIR_WRITE = 1;
  // The bench's view of a slot: the framer only sees LIVE or not.
  localparam int Q_FREE = 0;
  localparam int Q_LIVE = 1;
  localparam int Q_FINISHED = 2;

  // ---------------------------------------------------------------- DUT ports
  logic                  clk;
  logic                  rst_n;
  logic                  dev_reset;
  logic                  wr_strobe;
  logic                  rd_strobe;
  logic [           1:0] mode_res;
  logic [PEND_DEPTH-1:0] slot_live;
  logic [PEND_DEPTH-1:0] slot_dir;
  logic [PEND_DEPTH-1:0] alloc_live;
  logic [           3:0] col_lat;
  logic [           3:0] col_cycles;
  logic [PEND_DEPTH-1:0] slot_complete;
  logic [PEND_DEPTH-1:0] slot_incomplete;
  logic                  col_overlap;
  logic                  orphan_evt;
  logic                  unjudged_evt;

  dcm_data_framer #(
      .PEND_DEPTH(PEND_DEPTH)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .dev_reset      (dev_reset),
      .wr_strobe      (wr_strobe),
      .rd_strobe      (rd_strobe),
      .mode_res       (mode_res),
      .slot_live      (slot_live),
      .slot_dir       (slot_dir),
      .alloc_live     (alloc_live),
      .col_lat        (col_lat),
      .col_cycles     (col_cycles),
      .slot_complete  (slot_complete),
      .slot_incomplete(slot_incomplete),
      .col_overlap    (col_overlap),
      .orphan_evt     (orphan_evt),
      .unjudged_evt   (unjudged_evt)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("TEST FAILED: tb_dcm_data_framer watchdog expired after %0d cycles", WATCHDOG_CYCLES);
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

  function automatic bit chance(input int percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  // ------------------------------------------------------------ window model
  // State after the last edge, from the "Data framing" section.
  int q_life[PEND_DEPTH];
  int q_dir[PEND_DEPTH];
  int w_start[PEND_DEPTH];
  int w_end[PEND_DEPTH];
  int blind;
  int mode_res_m;
  bit model_valid;

  // Combinational results of the last cycle, for directed checks.
  logic [PEND_DEPTH-1:0] seen_complete;
  logic [PEND_DEPTH-1:0] seen_incomplete;
  logic seen_overlap;
  logic seen_orphan;
  logic seen_unjudged;
  logic [PEND_DEPTH-1:0] seen_alloc;

  typedef struct {
    bit rst;
    bit dev_reset;
    bit wr;
    bit rd;
    // This cycle's column command and its L and D (L and D are driven in
    // every cycle; without a command they only probe the overlap verdict).
    bit col;
    int col_dir;
    int lat;
    int cycles;
    bit bank_closed;
    // LIVE slots abandoned by this cycle's command.
    logic [PEND_DEPTH-1:0] abandon_mask;
    // Chance, per finished slot, that the report captures it this cycle.
    int release_pct;
    bit mode_change;
    int next_res;
  } stim_t;

  function automatic stim_t idle_stim();
    stim_t st;
    st.rst = 1'b0;
    st.dev_reset = 1'b0;
    st.wr = 1'b0;
    st.rd = 1'b0;
    st.col = 1'b0;
    st.col_dir = DIR_READ;
    st.lat = 1;
    st.cycles = 1;
    st.bank_closed = 1'b0;
    st.abandon_mask = '0;
    st.release_pct = 100;
    st.mode_change = 1'b0;
    st.next_res = R_KNOWN;
    return st;
  endfunction

  function automatic int lowest_free();
    for (int s = 0; s < PEND_DEPTH; s++) if (q_life[s] == Q_FREE) return s;
    return -1;
  endfunction

  function automatic int count_live();
    int n = 0;
    for (int s = 0; s < PEND_DEPTH; s++) if (q_life[s] == Q_LIVE) n++;
    return n;
  endfunction

  function automatic int active_slot();
    for (int s = 0; s < PEND_DEPTH; s++) if (q_life[s] == Q_LIVE && w_start[s] == 0) return s;
    return -1;
  endfunction

  // One S1 cycle, entered 1 time unit after a rising edge; runs only in the
  // cycle engine below so that the simulator builds its body once.
  task automatic do_cycle(input stim_t st);
    logic [PEND_DEPTH-1:0] complete_v;
    logic [PEND_DEPTH-1:0] incomplete_v;
    logic [PEND_DEPTH-1:0] alloc_v;
    int active;
    int n_active;
    bit own_strobe;
    bit unowned;
    bit judged;
    bit overlap;
    int target;

    cycle_no++;
    // Windows of this cycle; refused overlap keeps it to one.
    active   = -1;
    n_active = 0;
    for (int s = 0; s < PEND_DEPTH; s++)
      if (q_life[s] == Q_LIVE && w_start[s] == 0) begin
        active = s;
        n_active++;
      end
    if (model_valid && !st.rst) expect_eq("model: at most one active window", 64'(n_active > 1), 0);

    complete_v = '0;
    incomplete_v = '0;
    unowned = 1'b0;
    if (st.dev_reset) unowned = st.wr || st.rd;
    else begin
      if (active >= 0) begin
        own_strobe = (q_dir[active] == DIR_WRITE) ? st.wr : st.rd;
        if (!own_strobe) incomplete_v[active] = 1'b1;
        else if (w_end[active] == 0) complete_v[active] = 1'b1;
      end
      unowned = (st.wr && !(active >= 0 && q_dir[active] == DIR_WRITE)) ||
          (st.rd && !(active >= 0 && q_dir[active] == DIR_READ));
    end
    judged  = !st.dev_reset && mode_res_m != R_UNKNOWN && blind == 0;

    overlap = 1'b0;
    for (int s = 0; s < PEND_DEPTH; s++)
      if (q_life[s] == Q_LIVE && !complete_v[s] && !incomplete_v[s])
        if (st.lat <= w_end[s] && w_start[s] <= st.lat + st.cycles - 1) overlap = 1'b1;

    // The queue's classification: a LIVE slot needs a FREE slot, a bank not
    // CLOSED, a known mode and no overlap.
    target  = lowest_free();
    alloc_v = '0;
    if (st.col && !st.dev_reset && target >= 0 && !st.bank_closed && mode_res_m != R_UNKNOWN &&
        !overlap)
      alloc_v[target] = 1'b1;

    rst_n = !st.rst;
    dev_reset = st.dev_reset;
    wr_strobe = st.wr;
    rd_strobe = st.rd;
    mode_res = 2'(mode_res_m);
    for (int s = 0; s < PEND_DEPTH; s++) begin
      slot_live[s] = (q_life[s] == Q_LIVE);
      // A slot not LIVE has no direction the framer may use.
      slot_dir[s]  = (q_life[s] == Q_LIVE) ? q_dir[s][0] : coin();
    end
    alloc_live = alloc_v;
    col_lat = 4'(st.lat);
    col_cycles = 4'(st.cycles);

    #6;

    seen_complete = slot_complete;
    seen_incomplete = slot_incomplete;
    seen_overlap = col_overlap;
    seen_orphan = orphan_evt;
    seen_unjudged = unjudged_evt;
    seen_alloc = alloc_v;
    if (model_valid && !st.rst) begin
      expect_eq("slot_complete", 64'(slot_complete), 64'(complete_v));
      expect_eq("slot_incomplete", 64'(slot_incomplete), 64'(incomplete_v));
      expect_eq("orphan_evt", 64'(orphan_evt), 64'(unowned && judged));
      expect_eq("unjudged_evt", 64'(unjudged_evt), 64'(unowned && !judged));
      if (!st.dev_reset) expect_eq("col_overlap", 64'(col_overlap), 64'(overlap));
    end

    // Next state.
    if (st.rst) begin
      for (int s = 0; s < PEND_DEPTH; s++) q_life[s] = Q_FREE;
      blind = BLIND_LOAD;
      model_valid = 1'b1;
    end else begin
      if (st.dev_reset || mode_res_m == R_UNKNOWN) blind = BLIND_LOAD;
      else if (blind > 0) blind--;
      for (int s = 0; s < PEND_DEPTH; s++) begin
        if (q_life[s] == Q_FINISHED && chance(st.release_pct)) q_life[s] = Q_FREE;
        else if (q_life[s] == Q_LIVE &&
                 (st.dev_reset || complete_v[s] || incomplete_v[s] || st.abandon_mask[s]))
          q_life[s] = Q_FINISHED;
        if (alloc_v[s]) begin
          w_start[s] = st.lat - 1;
          w_end[s]   = st.lat + st.cycles - 2;
        end else begin
          if (w_start[s] > 0) w_start[s]--;
          w_end[s]--;
        end
      end
      if (st.col && !st.dev_reset && target >= 0) begin
        q_life[target] = alloc_v[target] ? Q_LIVE : Q_FINISHED;
        q_dir[target]  = st.col_dir;
      end
    end
    if (st.mode_change) mode_res_m = st.next_res;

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
  task automatic monitor_reset(input int cycles, input int res);
    stim_t st = idle_stim();
    st.rst = 1'b1;
    st.mode_change = 1'b1;
    st.next_res = res;
    for (int i = 0; i < cycles; i++) step(st);
  endtask

  // Idle until nothing is LIVE and strobes are judged again.
  task automatic settle();
    for (int i = 0; i < 80 && (count_live() > 0 || blind > 0); i++) step(idle_stim());
    expect_eq("directed settled", 64'(count_live() == 0 && blind == 0), 64'd1);
  endtask

  function automatic stim_t col_stim(input int dir, input int lat, input int cycles);
    stim_t st = idle_stim();
    st.col = 1'b1;
    st.col_dir = dir;
    st.lat = lat;
    st.cycles = cycles;
    return st;
  endfunction

  function automatic stim_t strobe_stim(input int dir, input bit own, input bit other);
    stim_t st = idle_stim();
    st.wr = (dir == DIR_WRITE) ? own : other;
    st.rd = (dir == DIR_READ) ? own : other;
    return st;
  endfunction

  // ------------------------------------------------------------ directed tests
  task automatic test_blind_after_reset();
    stim_t st;
    $display("[tb_dcm_data_framer] blind interval after monitor reset");
    monitor_reset(2, R_CONFIG);
    for (int i = 0; i < 30; i++) begin
      st = idle_stim();
      st.wr = 1'b1;
      st.rd = (i % 3 == 0);
      step(st);
      if (i < BLIND_LOAD) begin
        expect_eq("directed unjudged after reset", 64'(seen_unjudged), 64'd1);
        expect_eq("directed no orphan after reset", 64'(seen_orphan), 64'd0);
      end else begin
        expect_eq("directed orphan once judged", 64'(seen_orphan), 64'd1);
        expect_eq("directed judged after 23 cycles", 64'(seen_unjudged), 64'd0);
      end
    end
  endtask

  // Every latency 1..15 for every data phase 1, 2, 4, 8: the own strobe is
  // high from the cycle after the command to one past the window.
  task automatic test_window_sweep();
    int phases[4] = '{1, 2, 4, 8};
    int dir;
    int complete_at;
    int orphans;
    $display("[tb_dcm_data_framer] windows for every latency and data phase");
    for (int p = 0; p < 4; p++) begin
      for (int lat = 1; lat <= 15; lat++) begin
        settle();
        // Read latency starts at 2; latency 1 is a write.
        dir = (lat == 1) ? DIR_WRITE : (lat + p) % 2;
        step(col_stim(dir, lat, phases[p]));
        expect_eq("directed sweep alloc", 64'(seen_alloc != '0), 64'd1);
        complete_at = -1;
        orphans = 0;
        for (int k = 1; k <= lat + phases[p]; k++) begin
          step(strobe_stim(dir, 1'b1, 1'b0));
          if (seen_complete != '0) begin
            expect_eq($sformatf("directed L=%0d D=%0d complete once", lat, phases[p]),
                      64'(complete_at), 64'hFFFF_FFFF_FFFF_FFFF);
            complete_at = k;
          end
          expect_eq("directed sweep no miss", 64'(seen_incomplete), 64'd0);
          if (seen_orphan) orphans++;
          // Before the window and one past it the strobe is unowned.
          expect_eq($sformatf("directed L=%0d D=%0d orphan at +%0d", lat, phases[p], k),
                    64'(seen_orphan), 64'(k < lat || k == lat + phases[p]));
        end
        expect_eq($sformatf("directed L=%0d D=%0d completes on its last beat", lat, phases[p]),
                  64'(complete_at), 64'(int'(lat + phases[p] - 1)));
        expect_eq("directed sweep orphan count", 64'(orphans), 64'(lat));
      end
    end
  endtask

  // A missed beat at the first, a middle and the last cycle of an 8-cycle
  // window; afterwards the slot owns nothing.
  task automatic test_missed_beat();
    int miss_at[3] = '{0, 4, 7};
    $display("[tb_dcm_data_framer] missed beat at the first, a middle and the last cycle");
    for (int m = 0; m < 3; m++) begin
      settle();
      step(col_stim(DIR_WRITE, 3, 8));
      step(idle_stim());
      step(idle_stim());
      for (int k = 0; k < 8; k++) begin
        step(strobe_stim(DIR_WRITE, k != miss_at[m], 1'b0));
        expect_eq($sformatf("directed miss at %0d incomplete", miss_at[m]),
                  64'(seen_incomplete != '0), 64'(k == miss_at[m]));
        expect_eq("directed miss never completes", 64'(seen_complete), 64'd0);
        expect_eq($sformatf("directed miss at %0d later strobes orphan", miss_at[m]),
                  64'(seen_orphan), 64'(k > miss_at[m]));
      end
    end
    // A one-cycle window missed.
    settle();
    step(col_stim(DIR_READ, 2, 1));
    step(idle_stim());
    step(strobe_stim(DIR_READ, 1'b0, 1'b0));
    expect_eq("directed one-cycle miss", 64'(seen_incomplete != '0), 64'd1);
  endtask

  task automatic test_opposite_direction();
    stim_t st;
    $display("[tb_dcm_data_framer] opposite-direction strobes during a window");
    settle();
    step(col_stim(DIR_READ, 2, 4));
    step(idle_stim());
    for (int k = 0; k < 4; k++) begin
      step(strobe_stim(DIR_READ, 1'b1, k % 2 == 0));
      expect_eq("directed opposite strobe orphan", 64'(seen_orphan), 64'(k % 2 == 0));
      expect_eq("directed own strobe is a beat", 64'(seen_incomplete), 64'd0);
    end
    expect_eq("directed completes despite opposite strobes", 64'(seen_complete != '0), 64'd1);
    // A write strobe during a write window, with a read strobe alongside.
    step(col_stim(DIR_WRITE, 1, 1));
    st = strobe_stim(DIR_WRITE, 1'b1, 1'b1);
    step(st);
    expect_eq("directed write beat with read orphan", 64'(seen_complete != '0), 64'd1);
    expect_eq("directed read orphan in write window", 64'(seen_orphan), 64'd1);
  endtask

  task automatic test_blind_after_mode_and_dev_reset();
    stim_t st;
    $display("[tb_dcm_data_framer] blind interval after UNKNOWN mode and device reset");
    settle();
    // Mode UNKNOWN for five cycles (reached with nothing LIVE), then KNOWN.
    st = idle_stim();
    st.mode_change = 1'b1;
    st.next_res = R_UNKNOWN;
    step(st);
    for (int i = 0; i < 5; i++) begin
      step(strobe_stim(DIR_READ, 1'b1, 1'b0));
      expect_eq("directed unjudged while UNKNOWN", 64'(seen_unjudged), 64'd1);
    end
    st = strobe_stim(DIR_READ, 1'b1, 1'b0);
    st.mode_change = 1'b1;
    st.next_res = R_KNOWN;
    step(st);
    expect_eq("directed unjudged on the last UNKNOWN cycle", 64'(seen_unjudged), 64'd1);
    for (int i = 0; i < BLIND_LOAD + 3; i++) begin
      step(strobe_stim(DIR_WRITE, 1'b1, 1'b0));
      expect_eq("directed blind after UNKNOWN", 64'(seen_unjudged), 64'(i < BLIND_LOAD));
      expect_eq("directed judged after UNKNOWN", 64'(seen_orphan), 64'(i >= BLIND_LOAD));
    end
    // Device reset over an active window: no beat and no verdict, every
    // strobe unjudged; the queue abandons the slot. First with the window's
    // strobe low (not a missed beat), then over a last beat (not complete).
    // The mode after a device reset comes from the configuration word.
    step(col_stim(DIR_READ, 2, 4));
    step(idle_stim());
    st = strobe_stim(DIR_READ, 1'b0, 1'b0);
    st.dev_reset = 1'b1;
    st.mode_change = 1'b1;
    st.next_res = R_CONFIG;
    step(st);
    expect_eq("directed dev reset: no missed beat", 64'(seen_incomplete), 64'd0);
    expect_eq("directed dev reset: no strobe, no count", 64'(seen_unjudged | seen_orphan), 64'd0);
    expect_eq("directed dev reset leaves nothing LIVE", 64'(count_live()), 64'd0);
    step(col_stim(DIR_WRITE, 1, 1));
    st = strobe_stim(DIR_WRITE, 1'b1, 1'b1);
    st.dev_reset = 1'b1;
    step(st);
    expect_eq("directed dev reset: last beat not complete", 64'(seen_complete), 64'd0);
    expect_eq("directed dev reset: strobes unjudged", 64'(seen_unjudged), 64'd1);
    expect_eq("directed dev reset: no orphan", 64'(seen_orphan), 64'd0);
    for (int i = 0; i < BLIND_LOAD + 3; i++) begin
      step(strobe_stim(DIR_READ, 1'b1, 1'b0));
      expect_eq("directed blind after device reset", 64'(seen_unjudged), 64'(i < BLIND_LOAD));
      expect_eq("directed judged after device reset", 64'(seen_orphan), 64'(i >= BLIND_LOAD));
    end
  endtask

  // Overlap on the boundaries, probed without a command so that the slot's
  // countdown moves on, then against a slot completing or missing now.
  task automatic probe(input int lat, input int cycles, input bit own, input int dir,
                       input bit want, input string what);
    stim_t st = strobe_stim(dir, own, 1'b0);
    st.lat = lat;
    st.cycles = cycles;
    step(st);
    expect_eq(what, 64'(seen_overlap), 64'(want));
  endtask

  task automatic test_overlap();
    $display("[tb_dcm_data_framer] overlap verdict on the boundaries");
    settle();
    // READ, latency 6, 4 cycles: window at +6..+9 from its command.
    step(col_stim(DIR_READ, 6, 4));
    // +1: start 5, end 8. L = end + 1 touches it from behind.
    probe(9, 1, 1'b0, DIR_READ, 1'b0, "directed touching after: no overlap");
    // +2: start 4, end 7. L = end shares one cycle.
    probe(7, 2, 1'b0, DIR_READ, 1'b1, "directed shared last cycle: overlap");
    // +3: start 3, end 6. L + D - 1 = start - 1 touches it from in front.
    probe(1, 2, 1'b0, DIR_READ, 1'b0, "directed touching before: no overlap");
    // +4: start 2, end 5. L + D - 1 = start shares one cycle.
    probe(1, 2, 1'b0, DIR_READ, 1'b1, "directed shared first cycle: overlap");
    // +5: start 1, end 4. A long phase covering the whole window.
    probe(1, 8, 1'b0, DIR_READ, 1'b1, "directed covering window: overlap");
    // +6: window active, beat (not the last): still LIVE, overlaps.
    probe(1, 1, 1'b1, DIR_READ, 1'b1, "directed active window with a beat: overlap");
    // +7: missed beat in this very cycle: not LIVE after the strobes.
    probe(1, 1, 1'b0, DIR_READ, 1'b0, "directed missing slot: no overlap");
    settle();
    // WRITE, latency 2, 1 cycle; at +2 its last beat: completing, no overlap.
    step(col_stim(DIR_WRITE, 2, 1));
    probe(1, 1, 1'b0, DIR_WRITE, 1'b1, "directed before last beat: overlap");
    probe(1, 1, 1'b1, DIR_WRITE, 1'b0, "directed completing slot: no overlap");
    settle();
    // Touching windows by allocation: both LIVE, both complete back to back;
    // a third sharing one cycle is refused.
    step(col_stim(DIR_READ, 4, 2));
    step(col_stim(DIR_WRITE, 5, 2));
    expect_eq("directed touching allocation LIVE", 64'(seen_alloc != '0), 64'd1);
    step(col_stim(DIR_WRITE, 3, 2));
    expect_eq("directed shared-cycle allocation refused", 64'(seen_overlap), 64'd1);
    expect_eq("directed refused allocation not LIVE", 64'(seen_alloc), 64'd0);
    // READ window at +4..+5, WRITE window at +6..+7 from the READ.
    step(idle_stim());
    step(strobe_stim(DIR_READ, 1'b1, 1'b0));
    step(strobe_stim(DIR_READ, 1'b1, 1'b0));
    expect_eq("directed first of touching completes", 64'(seen_complete != '0), 64'd1);
    step(strobe_stim(DIR_WRITE, 1'b1, 1'b0));
    step(strobe_stim(DIR_WRITE, 1'b1, 1'b0));
    expect_eq("directed second of touching completes", 64'(seen_complete != '0), 64'd1);
    settle();
    // A slot abandoned by a command owns nothing: no overlap with its window.
    step(col_stim(DIR_READ, 8, 2));
    begin
      stim_t st = idle_stim();
      st.abandon_mask = '1;
      step(st);
    end
    probe(7, 1, 1'b0, DIR_READ, 1'b0, "directed abandoned slot: no overlap");
  endtask

  // ------------------------------------------------------------- random phase
  int rst_left;
  int dev_reset_left;
  int mode_bl;
  int mode_rl;
  int mode_wl;
  int cov_complete;
  int cov_incomplete;
  int cov_orphan;
  int cov_unjudged;
  int cov_overlap;

  function automatic stim_t random_stim();
    stim_t st = idle_stim();
    int active = active_slot();
    int pick;
    if (rst_left == 0 && $urandom_range(2999, 0) == 0) rst_left = $urandom_range(3, 1);
    if (rst_left > 0) begin
      rst_left--;
      st.rst = 1'b1;
      st.mode_change = 1'b1;
      st.next_res = coin() ? R_CONFIG : R_UNKNOWN;
    end
    if (dev_reset_left == 0 && $urandom_range(399, 0) == 0) dev_reset_left = $urandom_range(3, 1);
    st.release_pct = 30;
    // Strobes: the active window's own strobe nearly always (half the time
    // under a device reset), stray ones rarely, in either direction.
    st.wr = chance(3);
    st.rd = chance(3);
    if (active >= 0 && chance(dev_reset_left > 0 ? 50 : 95)) begin
      if (q_dir[active] == DIR_WRITE) st.wr = 1'b1;
      else st.rd = 1'b1;
    end
    // L and D: usually the mode's, sometimes any legal pair.
    st.col_dir = coin() ? DIR_WRITE : DIR_READ;
    if (chance(70)) begin
      st.lat = (st.col_dir == DIR_WRITE) ? mode_wl : mode_rl;
      st.cycles = 1 << (mode_bl - 1);
    end else begin
      st.lat = (st.col_dir == DIR_WRITE) ? $urandom_range(15, 1) : $urandom_range(15, 2);
      st.cycles = 1 << $urandom_range(3, 0);
    end
    if (dev_reset_left > 0) begin
      dev_reset_left--;
      st.dev_reset = 1'b1;
      if (coin()) begin
        st.mode_change = 1'b1;
        st.next_res = coin() ? R_CONFIG : R_UNKNOWN;
      end
    end else begin
      pick = $urandom_range(99, 0);
      if (pick < 35) begin
        st.col = 1'b1;
        st.bank_closed = chance(5);
      end else if (pick < 38) begin
        // PRECHARGE, REFRESH and the like: some LIVE slots go.
        st.abandon_mask = PEND_DEPTH'($urandom());
      end else if (pick < 39) begin
        // An illegal mode write: all LIVE go, the mode becomes UNKNOWN.
        st.abandon_mask = '1;
        st.mode_change = 1'b1;
        st.next_res = R_UNKNOWN;
      end else if (pick < 40 && count_live() == 0) begin
        // A legal mode write or a configuration change, nothing LIVE.
        st.mode_change = 1'b1;
        st.next_res = $urandom_range(2, 0);
        mode_bl = $urandom_range(4, 1);
        mode_rl = $urandom_range(15, 2);
        mode_wl = $urandom_range(15, 1);
      end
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
    blind = BLIND_LOAD;
    mode_res_m = R_UNKNOWN;
    model_valid = 1'b0;
    rst_left = 0;
    dev_reset_left = 0;
    mode_bl = 2;
    mode_rl = 5;
    mode_wl = 4;
    cov_complete = 0;
    cov_incomplete = 0;
    cov_orphan = 0;
    cov_unjudged = 0;
    cov_overlap = 0;
    for (int s = 0; s < PEND_DEPTH; s++) begin
      q_life[s]  = Q_FREE;
      q_dir[s]   = 0;
      w_start[s] = 0;
      w_end[s]   = 0;
    end
    rst_n = 1'b0;
    dev_reset = 1'b0;
    wr_strobe = 1'b0;
    rd_strobe = 1'b0;
    mode_res = '0;
    slot_live = '0;
    slot_dir = '0;
    alloc_live = '0;
    col_lat = 4'd1;
    col_cycles = 4'd1;
    @(posedge clk);
    #1;
    test_blind_after_reset();
    test_window_sweep();
    test_missed_beat();
    test_opposite_direction();
    test_blind_after_mode_and_dev_reset();
    test_overlap();

    $display("[tb_dcm_data_framer] random phase, seed %0d, %0d cycles", seed, RANDOM_CYCLES);
    monitor_reset(2, R_KNOWN);
    for (int i = 0; i < RANDOM_CYCLES; i++) begin
      st = random_stim();
      step(st);
      if (!st.rst) begin
        if (seen_complete != '0) cov_complete++;
        if (seen_incomplete != '0) cov_incomplete++;
        if (seen_orphan === 1'b1) cov_orphan++;
        if (seen_unjudged === 1'b1) cov_unjudged++;
        if (st.col && seen_overlap === 1'b1) cov_overlap++;
      end
    end
    $display(
        "[tb_dcm_data_framer] random coverage: complete=%0d incomplete=%0d orphan=%0d unjudged=%0d overlap=%0d",
        cov_complete, cov_incomplete, cov_orphan, cov_unjudged, cov_overlap);
    if (cov_complete == 0 || cov_incomplete == 0 || cov_orphan == 0 || cov_unjudged == 0 ||
        cov_overlap == 0) begin
      $display("TEST FAILED: tb_dcm_data_framer random phase missed a case");
      $fatal(1);
    end
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED: tb_dcm_data_framer checks=%0d", checks);
      $finish;
    end else begin
      $display("TEST FAILED: tb_dcm_data_framer errors=%0d checks=%0d", errors, checks);
      $fatal(1);
    end
  end

endmodule
