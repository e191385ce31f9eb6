// Unit bench for dcm_bank_tracker: every legality row from each bank state,
// abandon masks and reasons, mode-write legality, REFRESH over mixed banks,
// resets, then random command streams against a bank model keyed by bank.
module tb_dcm_bank_tracker #(
    parameter int BANKS = 16,
    parameter int ROW_W = 16
);

  localparam int BA_W = $clog2(BANKS);
  localparam int MAX_ERRORS_SHOWN = 20;
  localparam int WATCHDOG_CYCLES = 100000;
  localparam int RANDOM_CYCLES = 30000;

  // Encodings from the specification, kept apart from the RTL header.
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
  localparam logic [1:0] S_UNKNOWN = 2'd0;
  localparam logic [1:0] S_CLOSED = 2'd1;
  localparam logic [1:0] S_OPEN = 2'd2;
  localparam logic [3:0] R_PRECHARGE = 4'd1;
  localparam logic [3:0] R_PRECHARGE_ALL = 4'd2;
  localparam logic [3:0] R_ILLEGAL_CMD = 4'd4;

  // What the bench drives in one S1 cycle.
  typedef struct packed {
    logic             rst_n;
    logic             dev_reset;
    kind_e            kind;
    logic [BA_W-1:0]  bank;
    logic [ROW_W-1:0] row;
    logic             mr0;
    logic             reserved;
    logic             any_live;
  } stim_t;

  typedef struct packed {
    logic [1:0]       state;
    logic [ROW_W-1:0] row;
  } bank_entry_t;

  // The reference model: the bank table in an associative array keyed by
  // bank, and the verdict of a command against it. Its functions take the
  // whole stimulus word and read only the fields each rule needs.
  /* verilator lint_off DECLFILENAME */  // the model class belongs to this bench only
  /* verilator lint_off UNUSEDSIGNAL */
  class bank_model;
    bank_entry_t table_by_bank[int];
    bit          known               = 1'b0;

    function void set_all(logic [1:0] state);
      for (int bank = 0; bank < BANKS; bank++) table_by_bank[bank] = '{state: state, row: '0};
      known = 1'b1;
    endfunction

    function logic [BANKS-1:0] open_mask();
      logic [BANKS-1:0] mask = '0;
      foreach (table_by_bank[bank]) if (table_by_bank[bank].state == S_OPEN) mask[bank] = 1'b1;
      return mask;
    endfunction

    function logic [1:0] state_of(int bank);
      return table_by_bank[bank].state;
    endfunction

    // Mode-write legality: no bank OPEN, nothing live, no reserved field.
    function bit mode_write_is_illegal(stim_t stim);
      return (open_mask() != '0) || stim.any_live || (stim.mr0 && stim.reserved);
    endfunction

    // Expected combinational verdict of 'stim' against the table.
    function void verdict(input stim_t stim, output logic [BANKS-1:0] abandon,
                          output logic [3:0] reason, output logic illegal, output logic mr0_legal,
                          output logic mode_illegal);
      logic [1:0] state = state_of(int'(stim.bank));
      abandon = '0;
      reason = '0;
      illegal = 1'b0;
      mr0_legal = 1'b0;
      mode_illegal = 1'b0;
      if (stim.dev_reset) return;
      case (stim.kind)
        K_ACTIVATE:
        if (state == S_OPEN) begin
          abandon[stim.bank] = 1'b1;
          reason = R_ILLEGAL_CMD;
          illegal = 1'b1;
        end
        K_READ, K_WRITE: illegal = (state == S_CLOSED);
        K_PRECHARGE: begin
          abandon[stim.bank] = 1'b1;
          reason = R_PRECHARGE;
        end
        K_PRECHARGE_ALL: begin
          abandon = '1;
          reason  = R_PRECHARGE_ALL;
        end
        K_REFRESH:
        if (open_mask() != '0) begin
          abandon = open_mask();
          reason  = R_ILLEGAL_CMD;
          illegal = 1'b1;
        end
        K_MODE_WRITE:
        if (mode_write_is_illegal(stim)) begin
          abandon = '1;
          reason = R_ILLEGAL_CMD;
          illegal = 1'b1;
          mode_illegal = 1'b1;
        end else begin
          mr0_legal = stim.mr0;
        end
        K_RESERVED: begin
          abandon = '1;
          reason  = R_ILLEGAL_CMD;
          illegal = 1'b1;
        end
        default: ;
      endcase
    endfunction

    // The table after the edge that ends the cycle of 'stim'.
    function void clock(stim_t stim);
      logic [BANKS-1:0] open_before = open_mask();
      int               bank = int'(stim.bank);
      if (!stim.rst_n) begin
        set_all(S_UNKNOWN);
        return;
      end
      if (!known) return;
      if (stim.dev_reset) begin
        set_all(S_CLOSED);
        return;
      end
      case (stim.kind)
        K_ACTIVATE:
        if (state_of(bank) == S_OPEN) table_by_bank[bank].state = S_UNKNOWN;
        else table_by_bank[bank] = '{state: S_OPEN, row: stim.row};
        K_PRECHARGE: table_by_bank[bank].state = S_CLOSED;
        K_PRECHARGE_ALL: set_all(S_CLOSED);
        K_REFRESH:
        for (int index = 0; index < BANKS; index++)
        if (open_before[index]) table_by_bank[index].state = S_UNKNOWN;
        K_RESERVED: set_all(S_UNKNOWN);
        default: ;
      endcase
    endfunction
  endclass
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on DECLFILENAME */

  logic                   clk;
  logic                   rst_n;
  logic                   dev_reset;
  logic [            3:0] cmd_kind;
  logic [       BA_W-1:0] cmd_bank;
  logic [      ROW_W-1:0] cmd_row;
  logic                   cmd_mr0;
  logic                   cmd_mode_reserved;
  logic                   any_live_after_strobes;
  wire  [    BANKS*2-1:0] bank_state_flat;
  wire  [BANKS*ROW_W-1:0] bank_row_flat;
  wire  [            1:0] cmd_bank_state;
  wire  [      ROW_W-1:0] cmd_bank_row;
  wire  [      BANKS-1:0] abandon_banks;
  wire  [            3:0] abandon_reason;
  wire                    illegal_evt;
  wire                    mr0_write_legal;
  wire                    mode_write_illegal;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  dcm_bank_tracker #(
      .BANKS(BANKS),
      .BA_W (BA_W),
      .ROW_W(ROW_W)
  ) dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .dev_reset             (dev_reset),
      .cmd_kind              (cmd_kind),
      .cmd_bank              (cmd_bank),
      .cmd_row               (cmd_row),
      .cmd_mr0               (cmd_mr0),
      .cmd_mode_reserved     (cmd_mode_reserved),
      .any_live_after_strobes(any_live_after_strobes),
      .bank_state_flat       (bank_state_flat),
      .bank_row_flat         (bank_row_flat),
      .cmd_bank_state        (cmd_bank_state),
      .cmd_bank_row          (cmd_bank_row),
      .abandon_banks         (abandon_banks),
      .abandon_reason        (abandon_reason),
      .illegal_evt           (illegal_evt),
      .mr0_write_legal       (mr0_write_legal),
      .mode_write_illegal    (mode_write_illegal)
  );

  int unsigned seed;
  int          checks = 0;
  int          errors = 0;
  int          cycle = 0;
  bank_model   model;
  // Stimulus coverage, required complete at the end: command kind against the
  // state of its bank; mode writes by {a bank OPEN, live, variant}, variant 0
  // register 0 legal fields, 1 register 0 reserved field, 2 another register.
  int          cov_kind_state                 [KINDS][3];
  int          cov_mode_write                 [    2][2] [3];
  int          cov_mode_write_all_unknown = 0;
  int          cov_refresh_mixed = 0;
  int          cov_dev_reset_mixed = 0;
  int          cov_rst_during_dev_reset = 0;
  int          cov_mid_reset = 0;

  `define CHECK(NAME, GOT, EXP) \
    begin \
      checks++; \
      if ((GOT) !== (EXP)) begin \
        errors++; \
        if (errors <= MAX_ERRORS_SHOWN) \
          $display("ERROR cycle %0d: %s got 'h%0h expected 'h%0h (kind %0d bank %0d)", \
                   cycle, NAME, GOT, EXP, cmd_kind, cmd_bank); \
      end \
    end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("TEST FAILED: tb_dcm_bank_tracker watchdog after %0d cycles", WATCHDOG_CYCLES);
    $fatal(1);
  end

  task automatic apply(input stim_t stim);
    rst_n                  = stim.rst_n;
    dev_reset              = stim.dev_reset;
    cmd_kind               = stim.kind;
    cmd_bank               = stim.bank;
    cmd_row                = stim.row;
    cmd_mr0                = stim.mr0;
    cmd_mode_reserved      = stim.reserved;
    any_live_after_strobes = stim.any_live;
  endtask

  // The registered table every cycle; the verdict in every cycle the monitor
  // acts on (rst_n high). Rows are defined only for OPEN banks.
  task automatic check_outputs(input stim_t stim);
    logic [BANKS-1:0] exp_abandon;
    logic [      3:0] exp_reason;
    logic             exp_illegal;
    logic             exp_mr0_legal;
    logic             exp_mode_illegal;
    if (!model.known) return;
    for (int bank = 0; bank < BANKS; bank++) begin
      `CHECK($sformatf("bank_state[%0d]", bank), bank_state_flat[bank*2+:2], model.state_of(bank))
      if (model.state_of(bank) == S_OPEN)
        `CHECK($sformatf("bank_row[%0d]", bank), bank_row_flat[bank*ROW_W+:ROW_W],
               model.table_by_bank[bank].row)
    end
    `CHECK("cmd_bank_state", cmd_bank_state, model.state_of(int'(stim.bank)))
    if (model.state_of(int'(stim.bank)) == S_OPEN)
      `CHECK("cmd_bank_row", cmd_bank_row, model.table_by_bank[int'(stim.bank)].row)
    if (!stim.rst_n) return;
    model.verdict(stim, exp_abandon, exp_reason, exp_illegal, exp_mr0_legal, exp_mode_illegal);
    `CHECK("illegal_evt", illegal_evt, exp_illegal)
    `CHECK("mr0_write_legal", mr0_write_legal, exp_mr0_legal)
    `CHECK("mode_write_illegal", mode_write_illegal, exp_mode_illegal)
    // During device reset the queue abandons every live slot itself; the
    // tracker's mask is not used then.
    if (!stim.dev_reset) begin
      `CHECK("abandon_banks", abandon_banks, exp_abandon)
      if (exp_abandon != '0) `CHECK("abandon_reason", abandon_reason, exp_reason)
    end
  endtask

  // Coverage reads only the fields that define its bins.
  /* verilator lint_off UNUSEDSIGNAL */
  task automatic sample_coverage(input stim_t stim);
    logic [BANKS-1:0] open_mask;
    int               unknown_banks = 0;
    int               closed_banks = 0;
    int               bank_state;
    int               variant;
    int               any_open;
    if (!model.known || !stim.rst_n) return;
    open_mask = model.open_mask();
    for (int bank = 0; bank < BANKS; bank++) begin
      if (model.state_of(bank) == S_UNKNOWN) unknown_banks++;
      if (model.state_of(bank) == S_CLOSED) closed_banks++;
    end
    if (stim.dev_reset) begin
      if ((open_mask != '0) && (unknown_banks > 0) && (closed_banks > 0)) cov_dev_reset_mixed++;
      return;
    end
    bank_state = int'(model.state_of(int'(stim.bank)));
    cov_kind_state[stim.kind][bank_state]++;
    if (stim.kind == K_MODE_WRITE) begin
      any_open = int'(open_mask != '0);
      variant  = stim.mr0 ? (stim.reserved ? 1 : 0) : 2;
      cov_mode_write[any_open][stim.any_live][variant]++;
      if ((unknown_banks == BANKS) && !stim.any_live && !stim.reserved)
        cov_mode_write_all_unknown++;
    end
    if ((stim.kind == K_REFRESH) && (open_mask != '0) && (unknown_banks > 0) && (closed_banks > 0))
      cov_refresh_mixed++;
  endtask
  /* verilator lint_on UNUSEDSIGNAL */

  // One S1 cycle: drive 1 after the edge, check just before the next edge,
  // then advance the model at that edge.
  task automatic run_cycle(input stim_t stim);
    apply(stim);
    #8;
    check_outputs(stim);
    sample_coverage(stim);
    if (!stim.rst_n && stim.dev_reset) cov_rst_during_dev_reset++;
    @(posedge clk);
    model.clock(stim);
    cycle++;
    #1;
  endtask

  // A command as the decoder presents it: register-0 flags only on a mode
  // write to register 0, reserved only with them.
  function automatic stim_t command(input kind_e kind, input int bank,
                                    input logic [ROW_W-1:0] row = ROW_W'($urandom),
                                    input logic reserved = 1'b0, input logic any_live = 1'b0);
    stim_t stim;
    stim.rst_n = 1'b1;
    stim.dev_reset = 1'b0;
    stim.kind = kind;
    stim.bank = BA_W'(bank);
    stim.row = row;
    stim.mr0 = (kind == K_MODE_WRITE) && (bank == 0);
    stim.reserved = stim.mr0 && reserved;
    stim.any_live = any_live;
    return stim;
  endfunction

  task automatic issue(input kind_e kind, input int bank);
    run_cycle(command(kind, bank));
  endtask

  task automatic monitor_reset(input int cycles);
    stim_t stim = command(K_DESELECT, 0);
    stim.rst_n = 1'b0;
    repeat (cycles) run_cycle(stim);
  endtask

  task automatic device_reset(input int cycles);
    stim_t stim = command(K_DESELECT, 0);
    stim.dev_reset = 1'b1;
    repeat (cycles) run_cycle(stim);
  endtask

  // Drive one bank into a state through commands only.
  task automatic force_state(input int bank, input logic [1:0] state);
    case (state)
      S_OPEN: begin
        if (model.state_of(bank) == S_OPEN) issue(K_PRECHARGE, bank);
        issue(K_ACTIVATE, bank);
      end
      S_CLOSED: issue(K_PRECHARGE, bank);
      default: begin
        if (model.state_of(bank) != S_OPEN) issue(K_ACTIVATE, bank);
        issue(K_ACTIVATE, bank);
      end
    endcase
  endtask

  // Every bank in a repeating UNKNOWN / CLOSED / OPEN pattern, rotated.
  task automatic mixed_banks(input int rotate);
    for (int bank = 0; bank < BANKS; bank++) force_state(bank, 2'((bank + rotate) % 3));
  endtask

  // Every command kind (and its variants) from each state of its bank, the
  // other banks mixed.
  task automatic directed_rows();
    logic [1:0] states[3] = '{S_UNKNOWN, S_CLOSED, S_OPEN};
    for (int state_index = 0; state_index < 3; state_index++) begin
      for (int kind = 0; kind < KINDS; kind++) begin
        for (int variant = 0; variant < 4; variant++) begin
          int bank = (kind == int'(K_MODE_WRITE) && variant < 2) ? 0 : $urandom_range(BANKS - 1, 0);
          mixed_banks(state_index + variant);
          force_state(bank, states[state_index]);
          run_cycle(command(kind_e'(kind), bank, ROW_W'($urandom), variant[0], variant[1]));
          run_cycle(command(K_NOP, bank));
        end
      end
    end
  endtask

  // Mode writes against UNKNOWN banks (not judged: legal), an OPEN bank,
  // live work, and every reserved field class.
  task automatic directed_mode_write();
    for (int live = 0; live < 2; live++) begin
      for (int variant = 0; variant < 3; variant++) begin
        monitor_reset(2);
        run_cycle(command(
                  K_MODE_WRITE, (variant == 2) ? 1 : 0, ROW_W'($urandom), variant == 1, 1'(live)));
        mixed_banks(variant);
        force_state(BANKS - 1, S_CLOSED);
        for (int bank = 0; bank < BANKS; bank++)
        if (model.state_of(bank) == S_OPEN) issue(K_PRECHARGE, bank);
        run_cycle(command(
                  K_MODE_WRITE, (variant == 2) ? 1 : 0, ROW_W'($urandom), variant == 1, 1'(live)));
        force_state(BANKS - 1, S_OPEN);
        run_cycle(command(
                  K_MODE_WRITE, (variant == 2) ? 1 : 0, ROW_W'($urandom), variant == 1, 1'(live)));
      end
    end
  endtask

  // REFRESH over a mix of OPEN, UNKNOWN and CLOSED banks; RESERVED from a mix;
  // device reset from a mix, held, and together with monitor reset.
  task automatic directed_global();
    for (int rotate = 0; rotate < 3; rotate++) begin
      mixed_banks(rotate);
      issue(K_REFRESH, $urandom_range(BANKS - 1, 0));
      issue(K_REFRESH, $urandom_range(BANKS - 1, 0));
      mixed_banks(rotate);
      issue(K_RESERVED, $urandom_range(BANKS - 1, 0));
      mixed_banks(rotate);
      device_reset(1);
      mixed_banks(rotate);
      device_reset(3);
      issue(K_ACTIVATE, 1);
    end
    mixed_banks(0);
    begin
      stim_t stim = command(K_DESELECT, 0);
      stim.rst_n = 1'b0;
      stim.dev_reset = 1'b1;
      run_cycle(stim);
      run_cycle(stim);
    end
    issue(K_NOP, 0);
  endtask

  function automatic kind_e random_kind();
    int pick = $urandom_range(99, 0);
    if (pick < 25) return K_ACTIVATE;
    if (pick < 37) return K_READ;
    if (pick < 49) return K_WRITE;
    if (pick < 61) return K_PRECHARGE;
    if (pick < 64) return K_PRECHARGE_ALL;
    if (pick < 69) return K_REFRESH;
    if (pick < 76) return K_MODE_WRITE;
    if (pick < 78) return K_RESERVED;
    if (pick < 89) return K_NOP;
    return K_DESELECT;
  endfunction

  task automatic random_phase();
    for (int index = 0; index < RANDOM_CYCLES; index++) begin
      kind_e kind = random_kind();
      int    bank = $urandom_range(BANKS - 1, 0);
      stim_t stim;
      if ((kind == K_MODE_WRITE) && ($urandom_range(1, 0) == 0)) bank = 0;
      stim = command(kind, bank, ROW_W'($urandom), $urandom_range(3, 0) == 0,
                     $urandom_range(3, 0) == 0);
      if ($urandom_range(299, 0) == 0) begin
        stim = command(K_DESELECT, 0);
        stim.dev_reset = 1'b1;
      end
      if ($urandom_range(999, 0) == 0) begin
        stim.rst_n = 1'b0;
        cov_mid_reset++;
      end
      run_cycle(stim);
    end
  endtask

  task automatic require_coverage();
    int missing = 0;
    for (int kind = 0; kind < KINDS; kind++)
      for (int state = 0; state < 3; state++)
        if (cov_kind_state[kind][state] == 0) begin
          missing++;
          $display("coverage hole: kind %0d from bank state %0d", kind, state);
        end
    for (int open = 0; open < 2; open++)
      for (int live = 0; live < 2; live++)
        for (int variant = 0; variant < 3; variant++)
          if (cov_mode_write[open][live][variant] == 0) begin
            missing++;
            $display("coverage hole: mode write open %0d live %0d variant %0d", open, live,
                     variant);
          end
    if (cov_mode_write_all_unknown == 0) missing++;
    if (cov_refresh_mixed == 0) missing++;
    if (cov_dev_reset_mixed == 0) missing++;
    if (cov_rst_during_dev_reset == 0) missing++;
    if (cov_mid_reset == 0) missing++;
    `CHECK("stimulus coverage holes", missing, 0)
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    model = new();
    // Monitor reset from time 0: the table is random until the first edge.
    rst_n = 1'b0;
    dev_reset = 1'b0;
    cmd_kind = K_DESELECT;
    cmd_bank = '0;
    cmd_row = '0;
    cmd_mr0 = 1'b0;
    cmd_mode_reserved = 1'b0;
    any_live_after_strobes = 1'b0;
    @(posedge clk);
    #1;
    monitor_reset(3);
    directed_rows();
    directed_mode_write();
    directed_global();
    random_phase();
    require_coverage();
    if ((errors == 0) && (checks > 0)) begin
      $display("TEST PASSED: tb_dcm_bank_tracker checks=%0d", checks);
      $finish;
    end else begin
      $display("TEST FAILED: tb_dcm_bank_tracker errors=%0d checks=%0d", errors, checks);
      $fatal(1);
    end
  end

endmodule

// The check macro belongs to this bench only.
`undef CHECK
