// Unit bench for dcs_viol_fifo: the violation FIFO and its valid/ready stream,
// occupancy and the overflow event (a record dropped when full and nothing
// leaves at that edge), against a queue model of the specification.
module tb_dcs_viol_fifo #(
    parameter int VIOL_DEPTH = 4,
    parameter int BA_W       = 4,
    parameter int FIG_W      = 8,
    parameter int TS_W       = 16,
    parameter int OCC_W      = 3
);
  localparam int WATCHDOG_CYCLES = 200000;
  localparam int RANDOM_CYCLES = 40000;
  localparam int MAX_SHOWN = 20;
  localparam int RULES = 15;

  typedef struct packed {
    logic [RULES-1:0] rules;
    logic [3:0]       kind;
    logic [BA_W-1:0]  bank;
    logic [FIG_W-1:0] spacing;
    logic [TS_W-1:0]  ts;
  } rec_t;

  logic             clk;
  logic             rst_n;
  logic [     14:0] s2_broken;
  logic [      3:0] s2_kind;
  logic [ BA_W-1:0] s2_bank;
  logic [FIG_W-1:0] s2_low_spacing;
  logic [ TS_W-1:0] s2_ts;
  wire              m_viol_valid;
  logic             m_viol_ready;
  wire  [     14:0] m_viol_rules;
  wire  [      3:0] m_viol_kind;
  wire  [ BA_W-1:0] m_viol_bank;
  wire  [FIG_W-1:0] m_viol_spacing;
  wire  [ TS_W-1:0] m_viol_ts;
  wire  [OCC_W-1:0] viol_occupancy;
  wire              overflow_evt;

  dcs_viol_fifo #(
      .VIOL_DEPTH(VIOL_DEPTH),
      .BA_W      (BA_W),
      .FIG_W     (FIG_W),
      .TS_W      (TS_W),
      .OCC_W     (OCC_W)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s2_broken     (s2_broken),
      .s2_kind       (s2_kind),
      .s2_bank       (s2_bank),
      .s2_low_spacing(s2_low_spacing),
      .s2_ts         (s2_ts),
      .m_viol_valid  (m_viol_valid),
      .m_viol_ready  (m_viol_ready),
      .m_viol_rules  (m_viol_rules),
      .m_viol_kind   (m_viol_kind),
      .m_viol_bank   (m_viol_bank),
      .m_viol_spacing(m_viol_spacing),
      .m_viol_ts     (m_viol_ts),
      .viol_occupancy(viol_occupancy),
      .overflow_evt  (overflow_evt)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("TEST FAILED: tb_dcs_viol_fifo watchdog after %0d cycles", WATCHDOG_CYCLES);
    $finish;
  end

  rec_t fifo                                                           [$];
  bit   synced;
  int   checks;
  int   errors;
  int   overflows;
  int   full_cycles;
  int   push_pop_full;  // a transfer and a push at one edge while full
  int   held_cycles;
  int   transfers;

  task automatic check(string what, logic [63:0] got, logic [63:0] exp);
    checks++;
    if (got !== exp) begin
      errors++;
      if (errors <= MAX_SHOWN)
        $display("[%0t] MISMATCH %s: expected 0x%0h got 0x%0h", $time, what, exp, got);
    end
  endtask

  task automatic compare();
    rec_t head = '0;
    bit   drop;
    if (!synced) return;
    if (fifo.size() > 0) head = fifo[0];
    check("m_viol_valid", 64'(m_viol_valid), 64'(fifo.size() > 0));
    check("m_viol_rules", 64'(m_viol_rules), 64'(head.rules));
    check("m_viol_kind", 64'(m_viol_kind), 64'(head.kind));
    check("m_viol_bank", 64'(m_viol_bank), 64'(head.bank));
    check("m_viol_spacing", 64'(m_viol_spacing), 64'(head.spacing));
    check("m_viol_ts", 64'(m_viol_ts), 64'(head.ts));
    check("viol_occupancy", 64'(viol_occupancy), 64'(fifo.size()));
    drop = s2_broken != 0 && fifo.size() == VIOL_DEPTH && !m_viol_ready;
    check("overflow_evt", 64'(overflow_evt), 64'(drop));
  endtask

  task automatic model_edge();
    rec_t r;
    if (!rst_n) begin
      synced = 1;
      fifo.delete();
      return;
    end
    if (fifo.size() == VIOL_DEPTH) full_cycles++;
    if (fifo.size() > 0 && !m_viol_ready) held_cycles++;
    if (fifo.size() == VIOL_DEPTH && m_viol_ready && s2_broken != 0) push_pop_full++;
    if (fifo.size() > 0 && m_viol_ready) begin
      void'(fifo.pop_front());
      transfers++;
    end
    if (s2_broken != 0) begin
      r = '{s2_broken, s2_kind, s2_bank, s2_low_spacing, s2_ts};
      if (fifo.size() < VIOL_DEPTH) fifo.push_back(r);
      else overflows++;
    end
  endtask

  task automatic cycle(bit rst, bit rec, bit ready);
    @(negedge clk);
    rst_n = !rst;
    s2_broken = rec ? 15'($urandom_range(32767, 1)) : '0;
    s2_kind = 4'($urandom);
    s2_bank = BA_W'($urandom);
    s2_low_spacing = FIG_W'($urandom);
    s2_ts = TS_W'($urandom);
    m_viol_ready = ready;
    #1;
    compare();
    @(posedge clk);
    model_edge();
  endtask

  initial begin
    int unsigned seed;
    rst_n = 0;
    s2_broken = '0;
    s2_kind = '0;
    s2_bank = '0;
    s2_low_spacing = '0;
    s2_ts = '0;
    m_viol_ready = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    synced = 0;
    checks = 0;
    errors = 0;
    overflows = 0;
    full_cycles = 0;
    push_pop_full = 0;
    held_cycles = 0;
    transfers = 0;
    // Directed: fill under back-pressure, overflow, transfer and push while
    // full, drain; one record per cycle with ready high; reset while full.
    repeat (3) cycle(1, 0, 0);
    repeat (VIOL_DEPTH + 3) cycle(0, 1, 0);
    cycle(0, 1, 1);
    cycle(0, 1, 0);
    repeat (VIOL_DEPTH + 2) cycle(0, 0, 1);
    repeat (20) cycle(0, 1, 1);
    repeat (VIOL_DEPTH) cycle(0, 1, 0);
    cycle(1, 1, 0);
    repeat (3) cycle(0, 0, 1);
    // Random: record and ready rates change every 500 cycles.
    for (int i = 0; i < RANDOM_CYCLES; i++) begin
      static int rec_pct = 50;
      static int ready_pct = 50;
      if (i % 500 == 0) begin
        rec_pct   = int'($urandom_range(100, 0));
        ready_pct = int'($urandom_range(100, 0));
      end
      cycle($urandom_range(999, 0) == 0, $urandom_range(99, 0) < rec_pct, $urandom_range(99, 0
            ) < ready_pct);
    end
    $display(
        "tb_dcs_viol_fifo: %0d checks, %0d mismatches; %0d transfers, %0d overflows, %0d full cycles, %0d push+pop while full, %0d held",
        checks, errors, transfers, overflows, full_cycles, push_pop_full, held_cycles);
    if (errors == 0 && checks > 0 && overflows > 0 && push_pop_full > 0 && held_cycles > 0)
      $display("TEST PASSED: tb_dcs_viol_fifo checks=%0d", checks);
    else $display("TEST FAILED: tb_dcs_viol_fifo errors=%0d checks=%0d", errors, checks);
    $finish;
  end
endmodule
