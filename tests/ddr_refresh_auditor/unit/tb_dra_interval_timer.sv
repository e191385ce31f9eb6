// Unit bench of dra_interval_timer: the tick period for short, long and
// one-cycle intervals, restarts at apply, device reset, the wait for the start
// of service and loss of tracking, against a model of the specification's table.
module tb_dra_interval_timer #(
    parameter int INTERVAL_W = 16
);
  localparam int CYCLES = 30000;
  localparam int WATCHDOG = 200000;

  logic                  clk;
  logic                  rst_n;
  logic                  tracking;
  logic                  dev_reset;
  logic                  waiting;
  logic                  cfg_apply;
  logic [INTERVAL_W-1:0] cur_interval_m1;
  wire                   tick;

  dra_interval_timer #(
      .INTERVAL_W(INTERVAL_W)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .tracking       (tracking),
      .dev_reset      (dev_reset),
      .waiting        (waiting),
      .cfg_apply      (cfg_apply),
      .cur_interval_m1(cur_interval_m1),
      .tick           (tick)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    #(10 * WATCHDOG);
    $display("TEST FAILED: tb_dra_interval_timer watchdog after %0d cycles", WATCHDOG);
    $fatal(1, "watchdog");
  end

  longint      m_timer;
  bit          m_known;
  longint      cycle;
  int unsigned n_fails;
  int unsigned n_checks;
  int unsigned n_ticks;
  int unsigned n_period_checks;
  longint      last_tick;  // cycle of the last tick in a run without restart

  function automatic void check(string name, logic [63:0] got, logic [63:0] exp);
    n_checks++;
    if (got !== exp) begin
      n_fails++;
      if (n_fails <= 20)
        $display("[%0d] MISMATCH %s: expected 0x%0h got 0x%0h", cycle, name, exp, got);
    end
  endfunction

  // One cycle with these inputs; the settings in force change only at an
  // apply edge, as dra_config's registers do.
  task automatic one_cycle(bit rst, bit dev, bit apply, bit new_tracking = 1,
                           logic [INTERVAL_W-1:0] new_m1 = '0, bit wait_in = 0);
    bit exp_tick;
    rst_n = rst;
    dev_reset = dev;
    cfg_apply = apply;
    waiting = wait_in;
    #3;
    if (m_known) begin
      exp_tick = tracking && !dev && !wait_in && m_timer == 0;
      check("tick", 64'(tick), 64'(exp_tick));
      if (exp_tick) begin
        n_ticks++;
        // Between two ticks with nothing restarting the timer: one period.
        if (last_tick >= 0) begin
          n_period_checks++;
          if (cycle - last_tick != longint'(cur_interval_m1) + 1) begin
            n_fails++;
            $display("[%0d] MISMATCH tick period %0d, interval %0d", cycle, cycle - last_tick,
                     longint'(cur_interval_m1) + 1);
          end
        end
        last_tick = cycle;
      end
    end
    @(posedge clk);
    if (!rst) begin
      m_timer = 0;
      m_known = 1;
    end else if (dev || apply || wait_in || !tracking) m_timer = 0;
    else if (m_timer == 0) m_timer = longint'(cur_interval_m1);
    else m_timer--;
    if (!rst || dev || apply || wait_in || !tracking) last_tick = -1;
    cycle++;
    #1;
    if (apply && rst) begin
      tracking = new_tracking;
      cur_interval_m1 = new_m1;
    end
  endtask

  function automatic logic [INTERVAL_W-1:0] rnd_m1();
    int unsigned pick = $urandom_range(7, 0);
    case (pick)
      0: return '0;
      1: return INTERVAL_W'(1);
      2: return INTERVAL_W'($urandom_range(300, 0));
      default: return INTERVAL_W'($urandom_range(20, 0));
    endcase
  endfunction

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    m_known = 0;
    m_timer = 0;
    cycle = 0;
    n_fails = 0;
    n_checks = 0;
    n_ticks = 0;
    n_period_checks = 0;
    last_tick = -1;
    tracking = 0;
    cur_interval_m1 = '0;
    #1;
    repeat (2) one_cycle(0, 0, 0);
    // Directed: T = 1, 3 and 5, each for a few periods, with a device reset
    // and a loss of tracking; then the largest interval.
    for (int m1 = 0; m1 < 5; m1 += 2) begin
      one_cycle(1, 0, 1, 1, INTERVAL_W'(m1));
      repeat (4 * (m1 + 1) + 3) one_cycle(1, 0, 0);
      repeat (2) one_cycle(1, 1, 0);
      repeat (2 * (m1 + 1) + 1) one_cycle(1, 0, 0);
      // Waiting for the start of service: held at 0, ticks in the first cycle after.
      repeat (3 * (m1 + 1)) one_cycle(1, 0, 0, 1, '0, 1);
      repeat (2 * (m1 + 1) + 1) one_cycle(1, 0, 0);
      one_cycle(1, 0, 1, 0, INTERVAL_W'(m1));
      repeat (3) one_cycle(1, 0, 0);
      one_cycle(1, 0, 1, 1, INTERVAL_W'(m1));
      repeat (2 * (m1 + 1) + 1) one_cycle(1, 0, 0);
    end
    one_cycle(1, 0, 1, 1, '1);
    repeat ((1 << INTERVAL_W) + 2) one_cycle(1, 0, 0);
    // Random: applies, device resets, block resets.
    for (int i = 0; i < CYCLES; i++)
    one_cycle($urandom_range(400, 0) != 0, $urandom_range(60, 0) == 0, $urandom_range(80, 0) == 0,
              $urandom_range(5, 0) != 0, rnd_m1(), $urandom_range(30, 0) == 0);
    $display(
        "tb_dra_interval_timer: %0d cycles, %0d tick checks, %0d ticks, %0d periods checked, %0d mismatches",
        cycle, n_checks, n_ticks, n_period_checks, n_fails);
    if (n_fails != 0 || n_checks == 0 || n_period_checks == 0) begin
      $display("TEST FAILED: tb_dra_interval_timer seed=%0d %0d mismatches", seed, n_fails);
      $fatal(1, "tb_dra_interval_timer");
    end
    $display("TEST PASSED: tb_dra_interval_timer seed=%0d", seed);
    $finish;
  end
endmodule
