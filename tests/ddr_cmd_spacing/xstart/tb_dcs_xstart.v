// X-start bench of the ddr_cmd_spacing RTL in Icarus (default parameter set):
// every register starts unknown, one reset edge with defined pins, then directed
// and seeded random traffic while every output is checked for X or Z each cycle.
// RTL `if` on an unknown takes the else branch, so this run can miss an X that a
// gate-level run of the same design would show.
module tb_dcs_xstart;
  // The RTL sets no timescale, so neither does the bench: a clock period is
  // ten time units, and every check counts cycles.
  localparam CLK_HALF = 5;
  // The specification resets every register group at any edge with rst_n low,
  // so one reset edge is enough; the decoder's S0 flops take the pins there.
  localparam RESET_CYCLES = 1;
  localparam DIRECTED_CYCLES = 90;
  localparam RANDOM_CYCLES = 400;
  localparam RUN_CYCLES = RESET_CYCLES + DIRECTED_CYCLES + RANDOM_CYCLES;
  localparam WATCHDOG_CYCLES = RUN_CYCLES + 20;

  // Default parameter set: BANKS=16, ROW_W=16, TS_W=16, CNT_W=16, FIG_W=8,
  // VIOL_DEPTH=4, so BA_W=4 and OCC_W=3.
  localparam BA_W = 4;
  localparam ROW_W = 16;
  localparam TS_W = 16;
  localparam CNT_W = 16;
  localparam FIG_W = 8;
  localparam OCC_W = 3;
  localparam RULES = 15;
  localparam CLASSES = 16;

  // Bits per cycle and group. Control: valid, occupancy, pulses, sticky flags,
  // sixteen class counters, command counter, first-error valid, smallest
  // spacings, applied flag, setting errors. Record: the m_viol_* fields.
  // Capture: the first_err_* fields. Pins: every input of the block.
  localparam CONTROL_BITS = 1 + OCC_W + CLASSES + CLASSES + CLASSES * CNT_W + CNT_W + 1
      + RULES * FIG_W + 1 + RULES;
  localparam RECORD_BITS = RULES + 4 + BA_W + FIG_W + TS_W;
  localparam CAPTURE_BITS = 4 + BA_W + FIG_W + TS_W;
  localparam PIN_BITS = 1 + 1 + 4 + BA_W + ROW_W + 1 + RULES + RULES * FIG_W + 1 + 1;
  localparam OUTPUT_BITS = CONTROL_BITS + RECORD_BITS + CAPTURE_BITS;
  localparam [1:0] GROUP_CONTROL = 2'd0;
  localparam [1:0] GROUP_RECORD = 2'd1;
  localparam [1:0] GROUP_CAPTURE = 2'd2;
  localparam [1:0] GROUP_PINS = 2'd3;
  localparam GROUPS = 4;
  localparam PORTS = 19;  // output ports, each tracked for movement

  // Pins {cs_n, ras_n, cas_n, we_n} of the project's truth table.
  localparam [3:0] PINS_DESELECT = 4'b1111;
  localparam [3:0] PINS_ACTIVATE = 4'b0011;
  localparam [3:0] PINS_READ = 4'b0101;
  localparam [3:0] PINS_WRITE = 4'b0100;
  localparam [3:0] PINS_PRECHARGE = 4'b0010;  // addr[10] high: PRECHARGE-ALL
  localparam [3:0] PINS_REFRESH = 4'b0001;
  localparam [3:0] PINS_MODE_WRITE = 4'b0000;
  localparam [ROW_W-1:0] ADDR_PALL = 16'h0400;

  // Directed figures, in cycles; rule k at [k*FIG_W +: FIG_W].
  localparam [FIG_W-1:0] FIG_RCD = 8'd4;
  localparam [FIG_W-1:0] FIG_RP = 8'd4;
  localparam [FIG_W-1:0] FIG_RAS = 8'd8;
  localparam [FIG_W-1:0] FIG_RC = 8'd10;
  localparam [FIG_W-1:0] FIG_RRD = 8'd3;
  localparam [FIG_W-1:0] FIG_FAW = 8'd12;
  localparam [FIG_W-1:0] FIG_CCD = 8'd4;
  localparam [FIG_W-1:0] FIG_RTW = 8'd6;
  localparam [FIG_W-1:0] FIG_WTR = 8'd6;
  localparam [FIG_W-1:0] FIG_WR = 8'd6;
  localparam [FIG_W-1:0] FIG_RTP = 8'd4;
  localparam [FIG_W-1:0] FIG_RFC = 8'd8;
  localparam [FIG_W-1:0] FIG_MRD = 8'd4;
  localparam [FIG_W-1:0] FIG_MOD = 8'd6;
  localparam [FIG_W-1:0] FIG_XPR = 8'd5;
  localparam [RULES*FIG_W-1:0] FIGURES = {
    FIG_XPR,
    FIG_MOD,
    FIG_MRD,
    FIG_RFC,
    FIG_RTP,
    FIG_WR,
    FIG_WTR,
    FIG_RTW,
    FIG_CCD,
    FIG_FAW,
    FIG_RRD,
    FIG_RC,
    FIG_RAS,
    FIG_RP,
    FIG_RCD
  };
  // The same with MRD enabled at a figure of 0: a nonsensical setting.
  localparam [RULES*FIG_W-1:0] FIGURES_MRD_ZERO = {
    FIG_XPR,
    FIG_MOD,
    8'd0,
    FIG_RFC,
    FIG_RTP,
    FIG_WR,
    FIG_WTR,
    FIG_RTW,
    FIG_CCD,
    FIG_FAW,
    FIG_RRD,
    FIG_RC,
    FIG_RAS,
    FIG_RP,
    FIG_RCD
  };
  localparam [RULES-1:0] ALL_RULES = {RULES{1'b1}};

  reg                      clk;
  reg                      rst_n;
  reg                      s_ddr_reset_n;
  reg                      s_ddr_cs_n;
  reg                      s_ddr_ras_n;
  reg                      s_ddr_cas_n;
  reg                      s_ddr_we_n;
  reg  [         BA_W-1:0] s_ddr_ba;
  reg  [        ROW_W-1:0] s_ddr_addr;
  reg                      cfg_apply;
  reg  [        RULES-1:0] cfg_rule_en;
  reg  [  RULES*FIG_W-1:0] cfg_figures;
  reg                      clear_sticky;
  reg                      m_viol_ready;
  wire                     m_viol_valid;
  wire [        RULES-1:0] m_viol_rules;
  wire [              3:0] m_viol_kind;
  wire [         BA_W-1:0] m_viol_bank;
  wire [        FIG_W-1:0] m_viol_spacing;
  wire [         TS_W-1:0] m_viol_ts;
  wire [        OCC_W-1:0] viol_occupancy;
  wire [      CLASSES-1:0] err_pulse;
  wire [      CLASSES-1:0] err_sticky;
  wire [CLASSES*CNT_W-1:0] err_count;
  wire [        CNT_W-1:0] cmd_count;
  wire                     first_err_valid;
  wire [              3:0] first_err_class;
  wire [         BA_W-1:0] first_err_bank;
  wire [        FIG_W-1:0] first_err_spacing;
  wire [         TS_W-1:0] first_err_ts;
  wire [  RULES*FIG_W-1:0] min_spacing;
  wire                     cfg_applied;
  wire [        RULES-1:0] cfg_err;

  ddr_cmd_spacing u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_ddr_reset_n    (s_ddr_reset_n),
      .s_ddr_cs_n       (s_ddr_cs_n),
      .s_ddr_ras_n      (s_ddr_ras_n),
      .s_ddr_cas_n      (s_ddr_cas_n),
      .s_ddr_we_n       (s_ddr_we_n),
      .s_ddr_ba         (s_ddr_ba),
      .s_ddr_addr       (s_ddr_addr),
      .cfg_apply        (cfg_apply),
      .cfg_rule_en      (cfg_rule_en),
      .cfg_figures      (cfg_figures),
      .clear_sticky     (clear_sticky),
      .m_viol_valid     (m_viol_valid),
      .m_viol_ready     (m_viol_ready),
      .m_viol_rules     (m_viol_rules),
      .m_viol_kind      (m_viol_kind),
      .m_viol_bank      (m_viol_bank),
      .m_viol_spacing   (m_viol_spacing),
      .m_viol_ts        (m_viol_ts),
      .viol_occupancy   (viol_occupancy),
      .err_pulse        (err_pulse),
      .err_sticky       (err_sticky),
      .err_count        (err_count),
      .cmd_count        (cmd_count),
      .first_err_valid  (first_err_valid),
      .first_err_class  (first_err_class),
      .first_err_bank   (first_err_bank),
      .first_err_spacing(first_err_spacing),
      .first_err_ts     (first_err_ts),
      .min_spacing      (min_spacing),
      .cfg_applied      (cfg_applied),
      .cfg_err          (cfg_err)
  );

  integer cycle;
  integer seed;
  integer unknown_bits;
  integer unknown_at_start;
  integer reported;
  integer record_cycles;
  integer capture_cycles;
  integer stall_cycles;
  integer dev_reset_cycles;
  integer apply_count;
  integer clear_count;
  integer failures;
  integer class_index;
  integer group_index;
  integer port_index;
  reg at_start;  // counting the X start: nothing is reported
  reg in_directed;
  reg [PORTS-1:0] port_moved;
  reg [31:0] pick;
  reg [63:0] class_label;

  // Bits checked per group, pulses per error class, and per output port its
  // value at the last check and its name for the verdict.
  integer group_bits[0:GROUPS-1];
  integer directed_pulses[0:CLASSES-1];
  integer total_pulses[0:CLASSES-1];
  reg [255:0] prev_value[0:PORTS-1];
  reg [159:0] port_name[0:PORTS-1];

  initial begin
    clk = 1'b0;
    forever #(CLK_HALF) clk = ~clk;
  end

  // Watchdog by cycle count: a run that stops early never reaches the verdict.
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("TEST FAILED: xstart watchdog after %0d cycles", WATCHDOG_CYCLES);
    $finish;
  end

  // Counts the bits of a value that are X or Z; the first few are printed.
  // Each value zero-extends into the 256-bit argument; only its own width is checked.
  task check_value;
    input [159:0] name;
    input [255:0] value;
    input integer width;
    integer bit_index;
    begin
      for (bit_index = 0; bit_index < width; bit_index = bit_index + 1) begin
        if (value[bit_index] !== 1'b0 && value[bit_index] !== 1'b1) begin
          if (at_start) begin
            unknown_at_start = unknown_at_start + 1;
          end else begin
            unknown_bits = unknown_bits + 1;
            if (reported < 20)
              $display(
                  "[%0d] CHECK FAILED %0s bit %0d is %b", cycle, name, bit_index, value[bit_index]
              );
            reported = reported + 1;
          end
        end
      end
    end
  endtask

  // An output port: X/Z check, its group's bit count, and whether it has
  // moved since the first cycle after reset.
  task check_port;
    input [159:0] name;
    input [4:0] port;
    input [1:0] group;
    input [255:0] value;
    input integer width;
    begin
      check_value(name, value, width);
      if (!at_start) begin
        group_bits[group] = group_bits[group] + width;
        port_name[port]   = name;
        if (cycle > 1 && value !== prev_value[port]) port_moved[port] = 1'b1;
        prev_value[port] = value;
      end
    end
  endtask

  /* verilator lint_off WIDTHEXPAND */
  task check_outputs;
    begin
      check_port("m_viol_valid", 5'd0, GROUP_CONTROL, m_viol_valid, 1);
      check_port("viol_occupancy", 5'd1, GROUP_CONTROL, viol_occupancy, OCC_W);
      check_port("err_pulse", 5'd2, GROUP_CONTROL, err_pulse, CLASSES);
      check_port("err_sticky", 5'd3, GROUP_CONTROL, err_sticky, CLASSES);
      check_port("err_count", 5'd4, GROUP_CONTROL, err_count, CLASSES * CNT_W);
      check_port("cmd_count", 5'd5, GROUP_CONTROL, cmd_count, CNT_W);
      check_port("first_err_valid", 5'd6, GROUP_CONTROL, first_err_valid, 1);
      check_port("min_spacing", 5'd7, GROUP_CONTROL, min_spacing, RULES * FIG_W);
      check_port("cfg_applied", 5'd8, GROUP_CONTROL, cfg_applied, 1);
      check_port("cfg_err", 5'd9, GROUP_CONTROL, cfg_err, RULES);
      // The specification gives the record and capture fields a value also
      // while unqualified (every m_viol_* field 0 while m_viol_valid is low,
      // every first_err_* field 0 while first_err_valid is low), so no field
      // is exempt on any cycle; qualified cycles are counted on their own so
      // that the run is known to have carried records and captures.
      check_port("m_viol_rules", 5'd10, GROUP_RECORD, m_viol_rules, RULES);
      check_port("m_viol_kind", 5'd11, GROUP_RECORD, m_viol_kind, 4);
      check_port("m_viol_bank", 5'd12, GROUP_RECORD, m_viol_bank, BA_W);
      check_port("m_viol_spacing", 5'd13, GROUP_RECORD, m_viol_spacing, FIG_W);
      check_port("m_viol_ts", 5'd14, GROUP_RECORD, m_viol_ts, TS_W);
      check_port("first_err_class", 5'd15, GROUP_CAPTURE, first_err_class, 4);
      check_port("first_err_bank", 5'd16, GROUP_CAPTURE, first_err_bank, BA_W);
      check_port("first_err_spacing", 5'd17, GROUP_CAPTURE, first_err_spacing, FIG_W);
      check_port("first_err_ts", 5'd18, GROUP_CAPTURE, first_err_ts, TS_W);
    end
  endtask

  // The pins as sampled at the edge just before: the bench must never feed
  // an unknown after the reset edge, or an X seen inside would be its own.
  task check_pins;
    begin
      check_value("rst_n", rst_n, 1);
      check_value("s_ddr_reset_n", s_ddr_reset_n, 1);
      check_value("s_ddr_ctl", {s_ddr_cs_n, s_ddr_ras_n, s_ddr_cas_n, s_ddr_we_n}, 4);
      check_value("s_ddr_ba", s_ddr_ba, BA_W);
      check_value("s_ddr_addr", s_ddr_addr, ROW_W);
      check_value("cfg_apply", cfg_apply, 1);
      check_value("cfg_rule_en", cfg_rule_en, RULES);
      check_value("cfg_figures", cfg_figures, RULES * FIG_W);
      check_value("clear_sticky", clear_sticky, 1);
      check_value("m_viol_ready", m_viol_ready, 1);
      group_bits[GROUP_PINS] = group_bits[GROUP_PINS] + PIN_BITS;
    end
  endtask
  /* verilator lint_on WIDTHEXPAND */

  // What the traffic reached: pulses per class, qualified fields, stalls.
  task count_events;
    begin
      for (class_index = 0; class_index < CLASSES; class_index = class_index + 1) begin
        if (err_pulse[class_index] === 1'b1) begin
          total_pulses[class_index] = total_pulses[class_index] + 1;
          if (in_directed) directed_pulses[class_index] = directed_pulses[class_index] + 1;
        end
      end
      if (m_viol_valid === 1'b1) record_cycles = record_cycles + 1;
      if (m_viol_valid === 1'b1 && m_viol_ready === 1'b0) stall_cycles = stall_cycles + 1;
      if (first_err_valid === 1'b1) capture_cycles = capture_cycles + 1;
      if (s_ddr_reset_n === 1'b0) dev_reset_cycles = dev_reset_cycles + 1;
      if (cfg_apply === 1'b1) apply_count = apply_count + 1;
      if (clear_sticky === 1'b1) clear_count = clear_count + 1;
    end
  endtask

  task command;
    input [3:0] pins;
    input [BA_W-1:0] bank;
    input [ROW_W-1:0] addr;
    begin
      {s_ddr_cs_n, s_ddr_ras_n, s_ddr_cas_n, s_ddr_we_n} = pins;
      s_ddr_ba = bank;
      s_ddr_addr = addr;
    end
  endtask

  // One cycle: check what the last edge produced (and the pins it sampled),
  // then drive the defaults of the next pin cycle.
  task step;
    begin
      @(negedge clk);
      cycle = cycle + 1;
      check_pins;
      check_outputs;
      count_events;
      command(PINS_DESELECT, {BA_W{1'b0}}, {ROW_W{1'b0}});
      cfg_apply    = 1'b0;
      clear_sticky = 1'b0;
    end
  endtask

  // A command held for one pin cycle.
  task issue;
    input [3:0] pins;
    input [BA_W-1:0] bank;
    input [ROW_W-1:0] addr;
    begin
      command(pins, bank, addr);
      step;
    end
  endtask

  task apply;
    input [RULES-1:0] rule_en;
    input [RULES*FIG_W-1:0] figures;
    begin
      cfg_rule_en = rule_en;
      cfg_figures = figures;
      cfg_apply   = 1'b1;
      step;
    end
  endtask

  function [8*8-1:0] class_name;
    input integer code;
    begin
      case (code)
        0: class_name = "RCD";
        1: class_name = "RP";
        2: class_name = "RAS";
        3: class_name = "RC";
        4: class_name = "RRD";
        5: class_name = "FAW";
        6: class_name = "CCD";
        7: class_name = "RTW";
        8: class_name = "WTR";
        9: class_name = "WR";
        10: class_name = "RTP";
        11: class_name = "RFC";
        12: class_name = "MRD";
        13: class_name = "MOD";
        14: class_name = "XPR";
        default: class_name = "OVERFLOW";
      endcase
    end
  endfunction

  initial begin
    cycle            = 0;
    seed             = 11;
    unknown_bits     = 0;
    unknown_at_start = 0;
    reported         = 0;
    record_cycles    = 0;
    capture_cycles   = 0;
    stall_cycles     = 0;
    dev_reset_cycles = 0;
    apply_count      = 0;
    clear_count      = 0;
    failures         = 0;
    in_directed      = 1'b0;
    port_moved       = {PORTS{1'b0}};
    for (group_index = 0; group_index < GROUPS; group_index = group_index + 1) begin
      group_bits[group_index] = 0;
    end
    for (class_index = 0; class_index < CLASSES; class_index = class_index + 1) begin
      directed_pulses[class_index] = 0;
      total_pulses[class_index]    = 0;
    end
    // Before the first edge every register is still unknown, and so are the
    // pins until the reset cycle starts: the X start.
    #1;
    at_start = 1'b1;
    check_outputs;
    at_start = 1'b0;
    $display("[0] output bits unknown before the first edge: %0d of %0d", unknown_at_start,
             OUTPUT_BITS);

    // The reset cycle: rst_n low and every input defined for one edge.
    #1;
    rst_n         = 1'b0;
    s_ddr_reset_n = 1'b1;
    command(PINS_DESELECT, {BA_W{1'b0}}, {ROW_W{1'b0}});
    cfg_apply    = 1'b0;
    cfg_rule_en  = {RULES{1'b0}};
    cfg_figures  = {(RULES * FIG_W) {1'b0}};
    clear_sticky = 1'b0;
    m_viol_ready = 1'b1;
    in_directed  = 1'b1;
    repeat (RESET_CYCLES) step;
    rst_n = 1'b1;

    // Late attach: nothing witnessed and nothing applied, so this pair is
    // observed (its smallest spacing moves) but not judged.
    step;
    issue(PINS_ACTIVATE, 4'd5, 16'h0123);
    issue(PINS_READ, 4'd5, 16'h0010);
    repeat (3) step;
    apply(ALL_RULES, FIGURES);
    repeat (3) step;

    // Device reset on the pins: every history becomes "long ago", witnessed.
    // Back-pressure over the burst that follows, so the FIFO fills and the
    // records after the fourth are dropped (OVERFLOW).
    s_ddr_reset_n = 1'b0;
    repeat (4) step;
    s_ddr_reset_n = 1'b1;
    m_viol_ready  = 1'b0;
    step;  // r: the release cycle
    step;  // r+1
    issue(PINS_ACTIVATE, 4'd0, 16'h0100);  // r+2: XPR 2 < 5
    issue(PINS_ACTIVATE, 4'd0, 16'h0101);  // r+3: RC 1 < 10, XPR
    issue(PINS_ACTIVATE, 4'd1, 16'h0102);  // r+4: RRD 1 < 3, XPR
    issue(PINS_ACTIVATE, 4'd2, 16'h0103);  // r+5: RRD; FIFO full after this record
    issue(PINS_ACTIVATE, 4'd3, 16'h0104);  // r+6: RRD, FAW 4 < 12; dropped: OVERFLOW
    issue(PINS_READ, 4'd1, 16'h0008);  // r+7: RCD 3 < 4
    issue(PINS_WRITE, 4'd1, 16'h0010);  // r+8: CCD 1 < 4, RTW 1 < 6
    issue(PINS_READ, 4'd2, 16'h0018);  // r+9: WTR 1 < 6, CCD
    issue(PINS_PRECHARGE, 4'd1, 16'h0000);  // r+10: RAS 6 < 8, WR 2 < 6, RTP 3 < 4
    issue(PINS_ACTIVATE, 4'd1, 16'h0200);  // r+11: RP 1 < 4, RC 7 < 10, FAW 8 < 12
    issue(PINS_REFRESH, 4'd0, 16'h0000);  // r+12: nothing broken
    issue(PINS_MODE_WRITE, 4'd0, 16'h0032);  // r+13: RFC 1 < 8
    issue(PINS_MODE_WRITE, 4'd0, 16'h0032);  // r+14: MRD 1 < 4, RFC
    issue(PINS_PRECHARGE, 4'd0, ADDR_PALL);  // r+15: RAS 4 < 8, RFC, MOD 1 < 6
    repeat (6) step;
    m_viol_ready = 1'b1;  // drain
    repeat (8) step;

    // Clear, then a nonsensical setting (MRD enabled at 0), then the figures
    // again; a mode-write pair under the zero figure is not judged.
    clear_sticky = 1'b1;
    step;
    repeat (3) step;
    apply(ALL_RULES, FIGURES_MRD_ZERO);
    $display("[%0d] MRD enabled at a figure of 0: cfg_err %b", cycle, cfg_err);
    issue(PINS_MODE_WRITE, 4'd0, 16'h0032);
    issue(PINS_MODE_WRITE, 4'd0, 16'h0032);
    repeat (4) step;
    apply(ALL_RULES, FIGURES);
    while (cycle < RESET_CYCLES + DIRECTED_CYCLES) step;
    in_directed = 1'b0;
    $display("[%0d] directed traffic: %0d records seen, %0d of them stalled", cycle, record_cycles,
             stall_cycles);

    // Seeded random pins: commands, back-pressure, device resets, clears and
    // applies with random enables and figures, all of them 0 or 1.
    repeat (RANDOM_CYCLES) begin
      pick = $random(seed);
      command(pick[3:0], pick[7:4], pick[31:16]);
      m_viol_ready = pick[9:8] != 2'd0;
      pick = $random(seed);
      s_ddr_reset_n = pick[5:0] != 6'd0;
      clear_sticky = pick[10:6] == 5'd0;
      if (pick[15:11] == 5'd0) begin
        cfg_apply = 1'b1;
        cfg_rule_en = pick[30:16];
        cfg_figures[31:0] = $random(seed);
        cfg_figures[63:32] = $random(seed);
        cfg_figures[95:64] = $random(seed);
        pick = $random(seed);
        cfg_figures[119:96] = pick[23:0];
      end
      step;
    end

    $display("xstart: %0d cycles checked; bits: %0d control, %0d record, %0d capture, %0d pins",
             cycle, group_bits[GROUP_CONTROL], group_bits[GROUP_RECORD], group_bits[GROUP_CAPTURE],
             group_bits[GROUP_PINS]);
    $display(
        "xstart: %0d record cycles, %0d stalled, %0d capture cycles, %0d device-reset cycles, %0d applies, %0d clears, %0d unknown bits",
        record_cycles, stall_cycles, capture_cycles, dev_reset_cycles, apply_count, clear_count,
        unknown_bits);
    for (class_index = 0; class_index < CLASSES; class_index = class_index + 1) begin
      class_label = class_name(class_index);
      $display("xstart: class %0d %0s pulses %0d directed, %0d in all", class_index, class_label,
               directed_pulses[class_index], total_pulses[class_index]);
    end

    if (unknown_at_start != OUTPUT_BITS) begin
      $display("TEST FAILED: %0d of %0d output bits unknown before the first edge",
               unknown_at_start, OUTPUT_BITS);
      failures = failures + 1;
    end
    if (cycle != RUN_CYCLES || group_bits[GROUP_CONTROL] != RUN_CYCLES * CONTROL_BITS
        || group_bits[GROUP_RECORD] != RUN_CYCLES * RECORD_BITS
        || group_bits[GROUP_CAPTURE] != RUN_CYCLES * CAPTURE_BITS
        || group_bits[GROUP_PINS] != RUN_CYCLES * PIN_BITS) begin
      $display("TEST FAILED: %0d cycles checked, %0d planned, or a group short of its plan", cycle,
               RUN_CYCLES);
      failures = failures + 1;
    end
    for (class_index = 0; class_index < CLASSES; class_index = class_index + 1) begin
      if (directed_pulses[class_index] == 0) begin
        class_label = class_name(class_index);
        $display("TEST FAILED: class %0s never fired in the directed traffic", class_label);
        failures = failures + 1;
      end
    end
    for (port_index = 0; port_index < PORTS; port_index = port_index + 1) begin
      if (!port_moved[port_index]) begin
        $display("TEST FAILED: output %0s never moved after reset", port_name[port_index]);
        failures = failures + 1;
      end
    end
    if (record_cycles == 0 || capture_cycles == 0 || stall_cycles == 0 || dev_reset_cycles == 0
        || apply_count < 3 || clear_count == 0) begin
      $display(
          "TEST FAILED: the traffic missed a record, capture, stall, device reset, apply or clear");
      failures = failures + 1;
    end
    if (unknown_bits != 0) begin
      $display("TEST FAILED: %0d bits X or Z after reset", unknown_bits);
      failures = failures + 1;
    end
    if (failures == 0)
      $display(
          "TEST PASSED: xstart checks=%0d",
          group_bits[GROUP_CONTROL] + group_bits[GROUP_RECORD] + group_bits[GROUP_CAPTURE]
      );
    $finish;
  end
endmodule
