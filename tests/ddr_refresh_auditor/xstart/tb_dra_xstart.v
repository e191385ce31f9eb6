// X-start bench of the ddr_refresh_auditor RTL in Icarus (default parameter set):
// every register starts unknown, rst_n is low for one edge with defined pins,
// then directed and seeded random traffic runs while every output is checked
// for X or Z each cycle. RTL `if` on an unknown takes the else branch, so this
// run can miss an X that a gate-level run of the netlist would show.
module tb_dra_xstart;
  // No timescale: the RTL has none, so delays are in the simulator's default
  // unit; a clock period is 10 of them, as 10 ns at 100 MHz.
  localparam CLK_HALF = 5;
  localparam BANKS = 16;
  localparam BA_W = 4;
  localparam ROW_W = 16;
  localparam INTERVAL_W = 16;
  localparam DEBT_W = 7;
  localparam TS_W = 16;
  localparam CNT_W = 16;
  // The specification resets every register at one edge with rst_n low.
  localparam RESET_CYCLES = 1;
  localparam DIRECTED_CYCLES = 200;
  localparam RANDOM_CYCLES = 600;
  localparam RUN_CYCLES = RESET_CYCLES + DIRECTED_CYCLES + RANDOM_CYCLES;
  // Output groups, bits per cycle: debt (valid, lo, hi, exact, waiting, worst),
  // configuration (applied, bad), bank view (open, unknown), status (pulses,
  // sticky flags, four class counters, refresh count), first-error capture.
  localparam GROUPS = 5;
  localparam GROUP_W = 3;
  localparam G_DEBT = 0, G_CONFIG = 1, G_BANK = 2, G_STATUS = 3, G_FIRST = 4;
  localparam DEBT_BITS = 1 + DEBT_W + DEBT_W + 1 + 1 + DEBT_W;
  localparam CONFIG_BITS = 2;
  localparam BANK_BITS = 2 * BANKS;
  localparam STATUS_BITS = 4 + 4 + 4 * CNT_W + CNT_W;
  localparam FIRST_BITS = 1 + 2 + BA_W + DEBT_W + DEBT_W + TS_W;
  localparam OUTPUT_BITS = DEBT_BITS + CONFIG_BITS + BANK_BITS + STATUS_BITS + FIRST_BITS;
  localparam PORTS = 23;
  localparam PORT_W = 5;
  localparam INPUT_BITS = 1 + 5 + BA_W + ROW_W + 1 + INTERVAL_W + 2 + 4 + 4 + 1;
  localparam CLASSES = 4;
  // Pins {cs_n, ras_n, cas_n, we_n} of the project's truth table.
  localparam CMD_DES = 4'b1111, CMD_NOP = 4'b0111, CMD_ACT = 4'b0011, CMD_RD = 4'b0101;
  localparam CMD_WR = 4'b0100, CMD_PRE = 4'b0010, CMD_REF = 4'b0001, CMD_MRS = 4'b0000;
  localparam CMD_RSV = 4'b0110;
  localparam [ROW_W-1:0] ADDR_PALL = 16'h0400;  // addr[10]: PRECHARGE-ALL
  localparam [ROW_W-1:0] ADDR_ONE_BANK = 16'h0000;
  localparam [1:0] MODE_1X = 2'd0, MODE_2X = 2'd1, MODE_4X = 2'd2, MODE_RESERVED = 2'd3;

  reg                   clk;
  reg                   rst_n;
  reg                   s_ddr_reset_n;
  reg                   s_ddr_cs_n;
  reg                   s_ddr_ras_n;
  reg                   s_ddr_cas_n;
  reg                   s_ddr_we_n;
  reg  [      BA_W-1:0] s_ddr_ba;
  reg  [     ROW_W-1:0] s_ddr_addr;
  reg                   cfg_apply;
  reg  [INTERVAL_W-1:0] cfg_interval;
  reg  [           1:0] cfg_fgr_mode;
  reg  [           3:0] cfg_postpone_limit;
  reg  [           3:0] cfg_pullin_limit;
  reg                   clear_sticky;
  wire                  debt_valid;
  wire [    DEBT_W-1:0] debt_lo;
  wire [    DEBT_W-1:0] debt_hi;
  wire                  debt_exact;
  wire                  debt_waiting;
  wire [    DEBT_W-1:0] worst_debt;
  wire [     CNT_W-1:0] refresh_count;
  wire                  cfg_applied;
  wire                  cfg_bad;
  wire [     BANKS-1:0] bank_open;
  wire [     BANKS-1:0] bank_unknown;
  wire [           3:0] err_pulse;
  wire [           3:0] err_sticky;
  wire [     CNT_W-1:0] overdue_count;
  wire [     CNT_W-1:0] excess_count;
  wire [     CNT_W-1:0] bank_open_count;
  wire [     CNT_W-1:0] config_count;
  wire                  first_err_valid;
  wire [           1:0] first_err_class;
  wire [      BA_W-1:0] first_err_bank;
  wire [    DEBT_W-1:0] first_err_lo;
  wire [    DEBT_W-1:0] first_err_hi;
  wire [      TS_W-1:0] first_err_ts;

  ddr_refresh_auditor u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_ddr_reset_n     (s_ddr_reset_n),
      .s_ddr_cs_n        (s_ddr_cs_n),
      .s_ddr_ras_n       (s_ddr_ras_n),
      .s_ddr_cas_n       (s_ddr_cas_n),
      .s_ddr_we_n        (s_ddr_we_n),
      .s_ddr_ba          (s_ddr_ba),
      .s_ddr_addr        (s_ddr_addr),
      .cfg_apply         (cfg_apply),
      .cfg_interval      (cfg_interval),
      .cfg_fgr_mode      (cfg_fgr_mode),
      .cfg_postpone_limit(cfg_postpone_limit),
      .cfg_pullin_limit  (cfg_pullin_limit),
      .clear_sticky      (clear_sticky),
      .debt_valid        (debt_valid),
      .debt_lo           (debt_lo),
      .debt_hi           (debt_hi),
      .debt_exact        (debt_exact),
      .debt_waiting      (debt_waiting),
      .worst_debt        (worst_debt),
      .refresh_count     (refresh_count),
      .cfg_applied       (cfg_applied),
      .cfg_bad           (cfg_bad),
      .bank_open         (bank_open),
      .bank_unknown      (bank_unknown),
      .err_pulse         (err_pulse),
      .err_sticky        (err_sticky),
      .overdue_count     (overdue_count),
      .excess_count      (excess_count),
      .bank_open_count   (bank_open_count),
      .config_count      (config_count),
      .first_err_valid   (first_err_valid),
      .first_err_class   (first_err_class),
      .first_err_bank    (first_err_bank),
      .first_err_lo      (first_err_lo),
      .first_err_hi      (first_err_hi),
      .first_err_ts      (first_err_ts)
  );

  integer cycle;
  integer seed;
  integer checked_cycles;
  integer unknown_bits;
  integer unknown_at_start;
  integer unknown_inputs;
  integer capture_cycles;
  integer failures;
  integer directed_end;
  integer random_block_resets;
  integer random_device_resets;
  integer index;
  integer verdict_bad;
  // Counting the X start before the first edge: nothing is reported.
  reg start_count;
  // The first check after the reset edge records each port's starting value.
  reg first_check;

  integer group_bits[0:GROUPS-1];
  integer class_pulses[0:CLASSES-1];
  integer directed_pulses[0:CLASSES-1];
  reg [31:0] first_value[0:PORTS-1];
  reg port_moved[0:PORTS-1];
  reg [8*24:1] port_name[0:PORTS-1];

  initial begin
    clk = 1'b0;
    forever #(CLK_HALF) clk = ~clk;
  end

  // A run that stops early never reaches the verdict.
  initial begin
    #((RUN_CYCLES + 50) * 2 * CLK_HALF);
    $display("TEST FAILED: xstart watchdog after %0d cycles", RUN_CYCLES + 50);
    $finish;
  end

  // Counts the bits of a value that are X or Z; the first few are printed.
  task check_bits;
    input [8*24:1] what;
    input [31:0] value;
    input integer width;
    integer bit_index;
    begin
      for (bit_index = 0; bit_index < width; bit_index = bit_index + 1) begin
        if (value[bit_index] !== 1'b0 && value[bit_index] !== 1'b1) begin
          unknown_bits = unknown_bits + 1;
          if (failures < 20 && !start_count)
            $display(
                "[%0d] CHECK FAILED %0s bit %0d is %b", cycle, what, bit_index, value[bit_index]
            );
          failures = failures + 1;
        end
      end
    end
  endtask

  // One output port: its bits are judged, counted in its group, and the port
  // is marked as moved once it differs from its value after the reset edge.
  task check_port;
    input [PORT_W-1:0] port;
    input [8*24:1] what;
    input [GROUP_W-1:0] group;
    input [31:0] value;
    input integer width;
    begin
      check_bits(what, value, width);
      group_bits[group] = group_bits[group] + width;
      port_name[port]   = what;
      if (first_check) first_value[port] = value;
      else if (value !== first_value[port]) port_moved[port] = 1'b1;
    end
  endtask

  // Every output is a flop that the specification defines from the reset edge
  // on, the first-error fields included (0 while first_err_valid is low), so
  // no field is left unjudged: each is checked on every cycle.
  // Each value zero-extends into the 32-bit argument; only its own width is checked.
  /* verilator lint_off WIDTHEXPAND */
  task check_outputs;
    begin
      check_port(0, "debt_valid", G_DEBT, debt_valid, 1);
      check_port(1, "debt_lo", G_DEBT, debt_lo, DEBT_W);
      check_port(2, "debt_hi", G_DEBT, debt_hi, DEBT_W);
      check_port(3, "debt_exact", G_DEBT, debt_exact, 1);
      check_port(4, "debt_waiting", G_DEBT, debt_waiting, 1);
      check_port(5, "worst_debt", G_DEBT, worst_debt, DEBT_W);
      check_port(6, "cfg_applied", G_CONFIG, cfg_applied, 1);
      check_port(7, "cfg_bad", G_CONFIG, cfg_bad, 1);
      check_port(8, "bank_open", G_BANK, bank_open, BANKS);
      check_port(9, "bank_unknown", G_BANK, bank_unknown, BANKS);
      check_port(10, "err_pulse", G_STATUS, err_pulse, 4);
      check_port(11, "err_sticky", G_STATUS, err_sticky, 4);
      check_port(12, "overdue_count", G_STATUS, overdue_count, CNT_W);
      check_port(13, "excess_count", G_STATUS, excess_count, CNT_W);
      check_port(14, "bank_open_count", G_STATUS, bank_open_count, CNT_W);
      check_port(15, "config_count", G_STATUS, config_count, CNT_W);
      check_port(16, "refresh_count", G_STATUS, refresh_count, CNT_W);
      check_port(17, "first_err_valid", G_FIRST, first_err_valid, 1);
      check_port(18, "first_err_class", G_FIRST, first_err_class, 2);
      check_port(19, "first_err_bank", G_FIRST, first_err_bank, BA_W);
      check_port(20, "first_err_lo", G_FIRST, first_err_lo, DEBT_W);
      check_port(21, "first_err_hi", G_FIRST, first_err_hi, DEBT_W);
      check_port(22, "first_err_ts", G_FIRST, first_err_ts, TS_W);
      first_check    = 1'b0;
      checked_cycles = checked_cycles + 1;
      for (index = 0; index < CLASSES; index = index + 1) begin
        if (err_pulse[index] === 1'b1) class_pulses[index] = class_pulses[index] + 1;
      end
      if (first_err_valid === 1'b1) capture_cycles = capture_cycles + 1;
    end
  endtask
  /* verilator lint_on WIDTHEXPAND */

  // The bench's own promise: from the reset cycle on every input is 0 or 1.
  task check_inputs;
    reg [INPUT_BITS-1:0] pins;
    integer bit_index;
    begin
      pins = {
        rst_n,
        s_ddr_cs_n,
        s_ddr_ras_n,
        s_ddr_cas_n,
        s_ddr_we_n,
        s_ddr_reset_n,
        s_ddr_ba,
        s_ddr_addr,
        cfg_apply,
        cfg_interval,
        cfg_fgr_mode,
        cfg_postpone_limit,
        cfg_pullin_limit,
        clear_sticky
      };
      for (bit_index = 0; bit_index < INPUT_BITS; bit_index = bit_index + 1) begin
        if (pins[bit_index] !== 1'b0 && pins[bit_index] !== 1'b1)
          unknown_inputs = unknown_inputs + 1;
      end
    end
  endtask

  task command;
    input [3:0] kind;  // {cs_n, ras_n, cas_n, we_n}; 4'b1xxx deselects
    input [BA_W-1:0] bank;
    input [ROW_W-1:0] addr;
    begin
      {s_ddr_cs_n, s_ddr_ras_n, s_ddr_cas_n, s_ddr_we_n} = kind;
      s_ddr_ba = bank;
      s_ddr_addr = addr;
    end
  endtask

  // A setting on the configuration pins with its apply pulse for the next edge.
  task apply;
    input [INTERVAL_W-1:0] interval;
    input [1:0] mode;
    input [3:0] postpone;
    input [3:0] pullin;
    begin
      cfg_interval       = interval;
      cfg_fgr_mode       = mode;
      cfg_postpone_limit = postpone;
      cfg_pullin_limit   = pullin;
      cfg_apply          = 1'b1;
    end
  endtask

  // One cycle: the pins set now are sampled at the next edge; at the falling
  // edge after it the outputs are checked and the pins return to idle.
  task step;
    begin
      check_inputs;
      @(negedge clk);
      check_outputs;
      command(CMD_DES, {BA_W{1'b0}}, {ROW_W{1'b0}});
      cfg_apply    = 1'b0;
      clear_sticky = 1'b0;
      rst_n        = 1'b1;
      cycle        = cycle + 1;
    end
  endtask

  task repeat_command;
    input [3:0] kind;
    input integer count;
    integer issued;
    begin
      for (issued = 0; issued < count; issued = issued + 1) begin
        command(kind, {BA_W{1'b0}}, {ROW_W{1'b0}});
        step;
      end
    end
  endtask

  reg [31:0] pick;
  reg [31:0] pick_cfg;

  initial begin
    cycle          = 0;
    seed           = 11;
    checked_cycles = 0;
    unknown_bits   = 0;
    unknown_inputs = 0;
    capture_cycles = 0;
    failures       = 0;
    verdict_bad    = 0;
    first_check    = 1'b1;
    for (index = 0; index < GROUPS; index = index + 1) group_bits[index] = 0;
    for (index = 0; index < CLASSES; index = index + 1) class_pulses[index] = 0;
    for (index = 0; index < PORTS; index = index + 1) port_moved[index] = 1'b0;
    // The reset cycle: every input defined, rst_n low for the one edge.
    rst_n = 1'b0;
    s_ddr_reset_n = 1'b1;
    command(CMD_DES, {BA_W{1'b0}}, {ROW_W{1'b0}});
    cfg_apply          = 1'b0;
    cfg_interval       = 16'd4;
    cfg_fgr_mode       = MODE_1X;
    cfg_postpone_limit = 4'd2;
    cfg_pullin_limit   = 4'd2;
    clear_sticky       = 1'b0;
    // Before the first edge every output flop is still unknown: the X start.
    #1;
    start_count = 1'b1;
    check_outputs;
    start_count = 1'b0;
    first_check = 1'b1;
    unknown_at_start = unknown_bits;
    unknown_bits = 0;
    failures = 0;
    checked_cycles = 0;
    for (index = 0; index < GROUPS; index = index + 1) group_bits[index] = 0;
    for (index = 0; index < CLASSES; index = index + 1) class_pulses[index] = 0;
    capture_cycles = 0;
    $display("[0] output bits unknown before the first edge: %0d of %0d", unknown_at_start,
             OUTPUT_BITS);

    // The reset edge; checked from the falling edge after it on. The step
    // releases rst_n, so the next edge is the first one out of reset.
    step;

    // Late attach: traffic before any apply is not judged; a REFRESH counts.
    repeat_command(CMD_NOP, 3);
    repeat_command(CMD_REF, 1);
    // An apply with the reserved mode: CONFIG, not tracked.
    apply(16'd4, MODE_RESERVED, 4'd2, 4'd2);
    step;
    repeat_command(CMD_NOP, 2);
    // A valid apply, 1x, interval 4, both limits 2: the full range.
    apply(16'd4, MODE_1X, 4'd2, 4'd2);
    step;
    // REFRESH with every bank UNKNOWN: not judged.
    repeat_command(CMD_REF, 1);
    command(CMD_ACT, 4'd3, 16'h0123);
    step;
    repeat_command(CMD_NOP, 2);

    // A device reset on the pins: every bank CLOSED, the debt waiting at 0.
    s_ddr_reset_n = 1'b0;
    repeat_command(CMD_NOP, 4);
    s_ddr_reset_n = 1'b1;
    repeat_command(CMD_NOP, 6);
    command(CMD_MRS, 4'd0, 16'h0000);
    step;
    command(CMD_PRE, 4'd0, ADDR_PALL);
    step;
    // A clear with no event in its cycle, so the next error is captured fresh.
    clear_sticky = 1'b1;
    step;
    // Start of service by ACTIVATE bank 5; then REFRESH with it OPEN: BANK_OPEN
    // with first_err_bank 5.
    command(CMD_ACT, 4'd5, 16'h0042);
    step;
    repeat_command(CMD_NOP, 1);
    repeat_command(CMD_REF, 1);
    command(CMD_PRE, 4'd5, ADDR_ONE_BANK);
    step;
    // No REFRESH for many intervals: OVERDUE once per interval.
    repeat_command(CMD_NOP, 16);
    // A clear in the middle of the overdue run: OVERDUE is captured next.
    clear_sticky = 1'b1;
    step;
    repeat_command(CMD_NOP, 12);
    // Back-to-back REFRESHes pay the debt and go on past the pull-in limit: no
    // EXCESS, as the greatest debt is unknown since the OVERDUE.
    repeat_command(CMD_REF, 16);
    repeat_command(CMD_NOP, 3);
    // Reads and writes do not touch the debt.
    command(CMD_ACT, 4'd9, 16'h0777);
    step;
    command(CMD_WR, 4'd9, 16'h0010);
    step;
    command(CMD_RD, 4'd9, 16'h0020);
    step;
    command(CMD_RSV, 4'd0, 16'h0000);
    step;
    command(CMD_PRE, 4'd9, ADDR_ONE_BANK);
    step;
    // Mode changes across applies: 1x to 2x and 2x to 4x, then back to 1x.
    apply(16'd8, MODE_2X, 4'd1, 4'd1);
    step;
    repeat_command(CMD_NOP, 10);
    repeat_command(CMD_REF, 2);
    apply(16'd8, MODE_4X, 4'd1, 4'd1);
    step;
    repeat_command(CMD_NOP, 12);
    // Both limits 0: the apply makes both bounds known again; the first REFRESH
    // meets the tick, the two after it are EXCESS.
    apply(16'd4, MODE_1X, 4'd0, 4'd0);
    clear_sticky = 1'b1;
    step;
    repeat_command(CMD_REF, 3);
    // A limit beyond the specification's and an interval not a multiple of 4 at 4x.
    apply(16'd4, MODE_1X, 4'd9, 4'd2);
    step;
    apply(16'd6, MODE_4X, 4'd2, 4'd2);
    step;
    apply(16'd0, MODE_1X, 4'd2, 4'd2);
    step;
    apply(16'd5, MODE_1X, 4'd2, 4'd2);
    step;
    repeat_command(CMD_NOP, 4);
    directed_end = cycle;
    while (cycle < RESET_CYCLES + DIRECTED_CYCLES) step;
    for (index = 0; index < CLASSES; index = index + 1) begin
      directed_pulses[index] = class_pulses[index];
    end
    $display(
        "[%0d] directed traffic: %0d cycles; pulses overdue %0d, excess %0d, bank open %0d, config %0d",
        cycle, directed_end, directed_pulses[0], directed_pulses[1], directed_pulses[2],
        directed_pulses[3]);

    // Seeded random pins: commands, device resets, applies of any setting,
    // clears and block resets (late attach), all defined values. The block
    // has no ready input, so there is no back-pressure to drive.
    random_block_resets  = 0;
    random_device_resets = 0;
    while (cycle < RUN_CYCLES) begin
      pick = $random(seed);
      pick_cfg = $random(seed);
      command(pick[3:0], pick[7:4], pick[31:16]);
      s_ddr_reset_n = pick[15:8] >= 8'd4;
      clear_sticky  = pick_cfg[4:0] == 5'd0;
      if (pick_cfg[10:5] == 6'd0)
        apply({11'd0, pick_cfg[15:11]}, pick_cfg[17:16], pick_cfg[21:18], pick_cfg[25:22]);
      rst_n = pick_cfg[31:26] != 6'd0;
      if (!rst_n) random_block_resets = random_block_resets + 1;
      if (!s_ddr_reset_n) random_device_resets = random_device_resets + 1;
      step;
    end

    $display(
        "xstart: %0d cycles checked, %0d output bits each, %0d unknown bits, %0d unknown inputs",
        checked_cycles, OUTPUT_BITS, unknown_bits, unknown_inputs);
    $display(
        "xstart: bits checked: debt %0d, configuration %0d, bank view %0d, status %0d, first error %0d",
        group_bits[G_DEBT], group_bits[G_CONFIG], group_bits[G_BANK], group_bits[G_STATUS],
        group_bits[G_FIRST]);
    $display(
        "xstart: pulses: overdue %0d, excess %0d, bank open %0d, config %0d; %0d capture cycles",
        class_pulses[0], class_pulses[1], class_pulses[2], class_pulses[3], capture_cycles);
    $display("xstart: random traffic: %0d block reset cycles, %0d device reset cycles",
             random_block_resets, random_device_resets);

    if (unknown_at_start != OUTPUT_BITS) begin
      $display("TEST FAILED: %0d of %0d output bits unknown before the first edge",
               unknown_at_start, OUTPUT_BITS);
      verdict_bad = 1;
    end
    if (directed_end > RESET_CYCLES + DIRECTED_CYCLES) begin
      $display("TEST FAILED: directed traffic took %0d cycles, %0d planned", directed_end,
               RESET_CYCLES + DIRECTED_CYCLES);
      verdict_bad = 1;
    end
    if (checked_cycles != RUN_CYCLES || group_bits[G_DEBT] != RUN_CYCLES * DEBT_BITS
        || group_bits[G_CONFIG] != RUN_CYCLES * CONFIG_BITS
        || group_bits[G_BANK] != RUN_CYCLES * BANK_BITS
        || group_bits[G_STATUS] != RUN_CYCLES * STATUS_BITS
        || group_bits[G_FIRST] != RUN_CYCLES * FIRST_BITS) begin
      $display("TEST FAILED: %0d cycles checked, %0d planned, or a group short", checked_cycles,
               RUN_CYCLES);
      verdict_bad = 1;
    end
    // Each class must fire in the directed traffic itself: the random part
    // could otherwise hide a directed path that no longer reaches its error.
    for (index = 0; index < CLASSES; index = index + 1) begin
      if (directed_pulses[index] == 0) begin
        $display("TEST FAILED: error class %0d never pulsed in the directed traffic", index);
        verdict_bad = 1;
      end
    end
    if (capture_cycles == 0) begin
      $display("TEST FAILED: no first error was captured");
      verdict_bad = 1;
    end
    for (index = 0; index < PORTS; index = index + 1) begin
      if (!port_moved[index]) begin
        $display("TEST FAILED: output %0s never moved", port_name[index]);
        verdict_bad = 1;
      end
    end
    if (unknown_inputs != 0) begin
      $display("TEST FAILED: %0d input bits X or Z after the first edge", unknown_inputs);
      verdict_bad = 1;
    end
    if (unknown_bits != 0) begin
      $display("TEST FAILED: %0d output bits X or Z", unknown_bits);
      verdict_bad = 1;
    end
    if (verdict_bad == 0)
      $display(
          "TEST PASSED: xstart checks=%0d",
          group_bits[G_DEBT] + group_bits[G_CONFIG]
               + group_bits[G_BANK] + group_bits[G_STATUS] + group_bits[G_FIRST]
      );
    $finish;
  end
endmodule
