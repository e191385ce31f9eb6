// Unit bench for dcm_cmd_decode: the S0 input registers and the command truth
// table, checked every half cycle against a model written from the
// specification's decode table, mode-register fields and device-reset rule.
module tb_dcm_cmd_decode #(
    parameter int BA_W  = 4,
    parameter int ROW_W = 16,
    parameter int COL_W = 10
);

  // Encodings from the specification (command kind), kept apart from the RTL
  // header so that a wrong constant there is caught here.
  typedef enum logic [3:0] {
    K_DESELECT      = 4'd0,
    K_NOP           = 4'd1,
    K_ACTIVATE      = 4'd2,
    K_READ          = 4'd3,
    K_WRITE         = 4'd4,
    K_PRECHARGE     = 4'd5,
    K_PRECHARGE_ALL = 4'd6,
    K_REFRESH       = 4'd7,
    K_MODE_WRITE    = 4'd8,
    K_RESERVED      = 4'd9
  } kind_e;
  localparam int KINDS = 10;
  localparam int MAX_ERRORS_SHOWN = 20;
  localparam int WATCHDOG_CYCLES = 200000;
  localparam int RANDOM_CYCLES = 20000;
  localparam int PALL_BIT = 10;

  typedef struct packed {
    logic             reset_n;
    logic             cs_n;
    logic             ras_n;
    logic             cas_n;
    logic             we_n;
    logic [BA_W-1:0]  ba;
    logic [ROW_W-1:0] addr;
    logic             wrdata_en;
    logic             rddata_valid;
  } pins_t;

  // One row of the decode table over {cs_n, ras_n, cas_n, we_n, addr[10]}:
  // a bit takes part in the match where its care bit is 1.
  typedef struct packed {
    logic [4:0] value;
    logic [4:0] care;
    kind_e      kind;
  } table_row_t;
  localparam int TABLE_ROWS = 10;
  localparam table_row_t DECODE_TABLE[TABLE_ROWS] = '{
      '{5'b10000, 5'b10000, K_DESELECT},
      '{5'b01110, 5'b11110, K_NOP},
      '{5'b00110, 5'b11110, K_ACTIVATE},
      '{5'b01010, 5'b11110, K_READ},
      '{5'b01000, 5'b11110, K_WRITE},
      '{5'b00100, 5'b11111, K_PRECHARGE},
      '{5'b00101, 5'b11111, K_PRECHARGE_ALL},
      '{5'b00010, 5'b11110, K_REFRESH},
      '{5'b00000, 5'b11110, K_MODE_WRITE},
      '{5'b01100, 5'b11110, K_RESERVED}
  };

  logic             clk;
  logic             s_ddr_reset_n;
  logic             s_ddr_cs_n;
  logic             s_ddr_ras_n;
  logic             s_ddr_cas_n;
  logic             s_ddr_we_n;
  logic [ BA_W-1:0] s_ddr_ba;
  logic [ROW_W-1:0] s_ddr_addr;
  logic             s_ddr_wrdata_en;
  logic             s_ddr_rddata_valid;
  wire              dev_reset;
  wire  [      3:0] cmd_kind;
  wire  [ BA_W-1:0] cmd_bank;
  wire  [ROW_W-1:0] cmd_row;
  wire  [COL_W-1:0] cmd_col;
  wire              cmd_mr0;
  wire  [      2:0] cmd_mode_bl;
  wire  [      3:0] cmd_mode_rl;
  wire  [      3:0] cmd_mode_wl;
  wire              cmd_mode_reserved;
  wire              wr_strobe;
  wire              rd_strobe;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  dcm_cmd_decode #(
      .BA_W (BA_W),
      .ROW_W(ROW_W),
      .COL_W(COL_W)
  ) dut (
      .clk               (clk),
      .s_ddr_reset_n     (s_ddr_reset_n),
      .s_ddr_cs_n        (s_ddr_cs_n),
      .s_ddr_ras_n       (s_ddr_ras_n),
      .s_ddr_cas_n       (s_ddr_cas_n),
      .s_ddr_we_n        (s_ddr_we_n),
      .s_ddr_ba          (s_ddr_ba),
      .s_ddr_addr        (s_ddr_addr),
      .s_ddr_wrdata_en   (s_ddr_wrdata_en),
      .s_ddr_rddata_valid(s_ddr_rddata_valid),
      .dev_reset         (dev_reset),
      .cmd_kind          (cmd_kind),
      .cmd_bank          (cmd_bank),
      .cmd_row           (cmd_row),
      .cmd_col           (cmd_col),
      .cmd_mr0           (cmd_mr0),
      .cmd_mode_bl       (cmd_mode_bl),
      .cmd_mode_rl       (cmd_mode_rl),
      .cmd_mode_wl       (cmd_mode_wl),
      .cmd_mode_reserved (cmd_mode_reserved),
      .wr_strobe         (wr_strobe),
      .rd_strobe         (rd_strobe)
  );

  int unsigned seed;
  int          checks = 0;
  int          errors = 0;
  int          cycle = 0;
  pins_t       s0_model;
  bit          s0_known = 1'b0;
  // Coverage of the stimulus, required complete at the end.
  int          cov_combo         [   32];
  int          cov_kind          [KINDS];
  int          cov_bl            [    8];
  int          cov_rl            [   16];
  int          cov_wl            [   16];
  int          cov_mr_other = 0;
  int          cov_reset_cmd = 0;

  `define CHECK(NAME, GOT, EXP) \
    begin \
      checks++; \
      if ((GOT) !== (EXP)) begin \
        errors++; \
        if (errors <= MAX_ERRORS_SHOWN) \
          $display("ERROR cycle %0d t=%0t: %s got 'h%0h expected 'h%0h", \
                   cycle, $time, NAME, GOT, EXP); \
      end \
    end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("TEST FAILED: tb_dcm_cmd_decode watchdog after %0d cycles", WATCHDOG_CYCLES);
    $fatal(1);
  end

  // The decode table applied to one pin combination; a combination matched by
  // no row or by two rows is an error in the table itself.
  function automatic kind_e table_kind(input logic [4:0] combo);
    kind_e found = K_DESELECT;
    int    match_count = 0;
    for (int row = 0; row < TABLE_ROWS; row++) begin
      if ((combo & DECODE_TABLE[row].care) === DECODE_TABLE[row].value) begin
        found = DECODE_TABLE[row].kind;
        match_count++;
      end
    end
    if (match_count != 1) begin
      $display("TEST FAILED: tb_dcm_cmd_decode table match_count %0d rows for %b", match_count,
               combo);
      $fatal(1);
    end
    return found;
  endfunction

  // Only the decoded pins of the word take part in the table.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [4:0] pin_combo(input pins_t pins);
    return {pins.cs_n, pins.ras_n, pins.cas_n, pins.we_n, pins.addr[PALL_BIT]};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic kind_e model_kind(input pins_t pins);
    if (!pins.reset_n) return K_DESELECT;
    return table_kind(pin_combo(pins));
  endfunction

  // Every output against the model of the S0 registers.
  task automatic check_outputs();
    kind_e       kind;
    logic        mr0;
    logic  [2:0] field_bl;
    logic  [3:0] field_rl;
    logic  [3:0] field_wl;
    logic        reserved;
    if (!s0_known) return;
    kind = model_kind(s0_model);
    mr0 = (kind == K_MODE_WRITE) && (s0_model.ba == '0);
    field_bl = s0_model.addr[2:0];
    field_rl = s0_model.addr[6:3];
    field_wl = s0_model.addr[10:7];
    reserved = mr0 && ((field_bl < 3'd1) || (field_bl > 3'd4) || (field_rl < 4'd2) ||
                       (field_wl < 4'd1));
    `CHECK("dev_reset", dev_reset, !s0_model.reset_n)
    `CHECK("cmd_kind", cmd_kind, kind)
    `CHECK("wr_strobe", wr_strobe, s0_model.wrdata_en)
    `CHECK("rd_strobe", rd_strobe, s0_model.rddata_valid)
    `CHECK("cmd_mr0", cmd_mr0, mr0)
    `CHECK("cmd_mode_reserved", cmd_mode_reserved, reserved)
    if (mr0) begin
      `CHECK("cmd_mode_bl", cmd_mode_bl, field_bl)
      `CHECK("cmd_mode_rl", cmd_mode_rl, field_rl)
      `CHECK("cmd_mode_wl", cmd_mode_wl, field_wl)
    end
    // The bank field is the command's ba for every command that can carry or
    // be charged with one (the first-error bank of an illegal command is ba).
    if ((kind != K_DESELECT) && (kind != K_NOP)) `CHECK("cmd_bank", cmd_bank, s0_model.ba)
    if (kind == K_ACTIVATE) `CHECK("cmd_row", cmd_row, s0_model.addr)
    if ((kind == K_READ) || (kind == K_WRITE)) `CHECK("cmd_col", cmd_col, s0_model.addr[COL_W-1:0])
  endtask

  task automatic apply(input pins_t pins);
    s_ddr_reset_n      = pins.reset_n;
    s_ddr_cs_n         = pins.cs_n;
    s_ddr_ras_n        = pins.ras_n;
    s_ddr_cas_n        = pins.cas_n;
    s_ddr_we_n         = pins.we_n;
    s_ddr_ba           = pins.ba;
    s_ddr_addr         = pins.addr;
    s_ddr_wrdata_en    = pins.wrdata_en;
    s_ddr_rddata_valid = pins.rddata_valid;
  endtask

  // One clock: 'early' on the pins from 1 after the edge, 'late' from mid
  // cycle to the next edge, which samples it. The outputs are checked in both
  // halves: they must follow the S0 registers, never the raw pins.
  task automatic run_cycle(input pins_t early, input pins_t late);
    apply(early);
    #3;
    check_outputs();
    #1;
    apply(late);
    #4;
    check_outputs();
    end_cycle(late);
  endtask

  // The edge that samples 'pins': the model's S0 registers take them.
  task automatic end_cycle(input pins_t pins);
    @(posedge clk);
    s0_model = pins;
    s0_known = 1'b1;
    cycle++;
    if (pins.reset_n) begin
      cov_kind[model_kind(pins)]++;
      cov_combo[pin_combo(pins)]++;
    end else if (pin_combo(pins) != 5'b11110) begin
      cov_reset_cmd++;
    end
    if (model_kind(pins) == K_MODE_WRITE) begin
      if (pins.ba == '0) begin
        cov_bl[pins.addr[2:0]]++;
        cov_rl[pins.addr[6:3]]++;
        cov_wl[pins.addr[10:7]]++;
      end else begin
        cov_mr_other++;
      end
    end
    #1;
  endtask

  task automatic run_steady(input pins_t pins);
    run_cycle(pins, pins);
  endtask

  function automatic pins_t random_pins();
    pins_t pins;
    pins.reset_n      = 1'b1;
    pins.cs_n         = 1'($urandom_range(1, 0));
    pins.ras_n        = 1'($urandom_range(1, 0));
    pins.cas_n        = 1'($urandom_range(1, 0));
    pins.we_n         = 1'($urandom_range(1, 0));
    pins.ba           = BA_W'($urandom);
    pins.addr         = ROW_W'($urandom);
    pins.wrdata_en    = 1'($urandom_range(1, 0));
    pins.rddata_valid = 1'($urandom_range(1, 0));
    return pins;
  endfunction

  function automatic pins_t command_pins(input logic [4:0] combo, input logic [BA_W-1:0] bank,
                                         input logic [ROW_W-1:0] addr);
    pins_t pins = random_pins();
    pins.cs_n = combo[4];
    pins.ras_n = combo[3];
    pins.cas_n = combo[2];
    pins.we_n = combo[1];
    pins.ba = bank;
    pins.addr = addr;
    pins.addr[PALL_BIT] = combo[0];
    return pins;
  endfunction

  function automatic pins_t nop_pins();
    return command_pins(5'b01110, '0, '0);
  endfunction

  // A single command between NOPs shows on the decoded outputs in the S1
  // cycle after the edge that sampled it, and in no other cycle.
  task automatic directed_s0_delay();
    pins_t read_pins;
    pins_t idle_pins;
    read_pins = command_pins(5'b01010, BA_W'(3), ROW_W'(16'h0155));
    run_steady(nop_pins());
    run_steady(read_pins);
    // The READ was sampled at the edge just passed: this cycle is its S1.
    idle_pins = nop_pins();
    apply(idle_pins);
    #3;
    `CHECK("S0 delay: kind in the READ's S1 cycle", cmd_kind, 4'(K_READ))
    `CHECK("S0 delay: bank in the READ's S1 cycle", cmd_bank, BA_W'(3))
    `CHECK("S0 delay: column in the READ's S1 cycle", cmd_col, COL_W'(16'h0155))
    #5;
    end_cycle(idle_pins);
    idle_pins = nop_pins();
    apply(idle_pins);
    #3;
    `CHECK("S0 delay: kind one cycle after the READ's S1", cmd_kind, 4'(K_NOP))
    #5;
    end_cycle(idle_pins);
    run_steady(read_pins);
    run_steady(nop_pins());
  endtask

  // All 32 combinations of cs_n, ras_n, cas_n, we_n, addr[10], with bank 0
  // and with a random bank, and again under device reset.
  task automatic exhaustive_combos();
    for (int combo = 0; combo < 32; combo++) begin
      run_steady(command_pins(5'(combo), '0, ROW_W'($urandom)));
      run_steady(command_pins(5'(combo), BA_W'($urandom_range((1 << BA_W) - 1, 1)), ROW_W'($urandom)
                 ));
    end
    for (int combo = 0; combo < 32; combo++) begin
      pins_t pins = command_pins(5'(combo), BA_W'($urandom), ROW_W'($urandom));
      pins.reset_n = 1'b0;
      run_steady(pins);
    end
  endtask

  // Every mode-register-0 field value, legal and reserved, and mode writes
  // to every other register.
  task automatic mode_fields();
    for (int bl = 0; bl < 8; bl++) begin
      for (int rl = 0; rl < 16; rl++) begin
        for (int wl = 0; wl < 16; wl++) begin
          logic [ROW_W-1:0] addr = ROW_W'($urandom);
          addr[2:0]  = 3'(bl);
          addr[6:3]  = 4'(rl);
          addr[10:7] = 4'(wl);
          run_steady(command_pins({4'b0000, addr[PALL_BIT]}, '0, addr));
        end
      end
    end
    for (int bank = 1; bank < (1 << BA_W); bank++) begin
      logic [ROW_W-1:0] addr = ROW_W'($urandom);
      addr[2:0] = 3'd0;
      run_steady(command_pins({4'b0000, addr[PALL_BIT]}, BA_W'(bank), addr));
    end
  endtask

  // Device reset held, pulsed for one cycle, and released under traffic.
  task automatic device_reset();
    pins_t pins;
    for (int index = 0; index < 200; index++) begin
      pins = random_pins();
      pins.reset_n = ($urandom_range(3, 0) != 0);
      if ($urandom_range(3, 0) == 0) pins.cs_n = 1'b0;
      run_steady(pins);
    end
    for (int index = 0; index < 8; index++) begin
      pins = random_pins();
      pins.cs_n = 1'b0;
      pins.reset_n = 1'b0;
      run_steady(pins);
    end
    pins = command_pins(5'b00000, '0, ROW_W'(16'h0419));
    pins.reset_n = 1'b0;
    run_steady(pins);
    pins.reset_n = 1'b1;
    run_steady(pins);
  endtask

  task automatic random_phase();
    for (int index = 0; index < RANDOM_CYCLES; index++) begin
      pins_t early = random_pins();
      pins_t late = random_pins();
      if ($urandom_range(15, 0) == 0) late.reset_n = 1'b0;
      if ($urandom_range(3, 0) == 0) late.ba = '0;
      run_cycle(early, late);
    end
  endtask

  task automatic require_coverage();
    int missing = 0;
    for (int combo = 0; combo < 32; combo++) if (cov_combo[combo] == 0) missing++;
    for (int kind = 0; kind < KINDS; kind++) if (cov_kind[kind] == 0) missing++;
    for (int value = 0; value < 8; value++) if (cov_bl[value] == 0) missing++;
    for (int value = 0; value < 16; value++) begin
      if (cov_rl[value] == 0) missing++;
      if (cov_wl[value] == 0) missing++;
    end
    if (cov_mr_other == 0) missing++;
    if (cov_reset_cmd == 0) missing++;
    `CHECK("stimulus coverage holes", missing, 0)
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    apply(nop_pins());
    @(posedge clk);
    #1;
    for (int index = 0; index < 4; index++) run_steady(nop_pins());
    directed_s0_delay();
    exhaustive_combos();
    mode_fields();
    device_reset();
    random_phase();
    require_coverage();
    if ((errors == 0) && (checks > 0)) begin
      $display("TEST PASSED: tb_dcm_cmd_decode checks=%0d", checks);
      $finish;
    end else begin
      $display("TEST FAILED: tb_dcm_cmd_decode errors=%0d checks=%0d", errors, checks);
      $fatal(1);
    end
  end

endmodule

// The check macro belongs to this bench only.
`undef CHECK
