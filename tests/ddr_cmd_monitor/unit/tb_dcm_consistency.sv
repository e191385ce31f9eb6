// Unit bench for dcm_consistency: every divergence condition and every
// agreeing case, several slots on one bank, the lowest divergent bank and
// non-live slots, then random slot and bank states against a model.
module tb_dcm_consistency #(
    parameter int PEND_DEPTH = 8,
    parameter int BANKS      = 16,
    parameter int ROW_W      = 16
);

  localparam int BA_W = $clog2(BANKS);
  localparam int MAX_ERRORS_SHOWN = 20;
  localparam int WATCHDOG_CYCLES = 200000;
  localparam int RANDOM_CYCLES = 50000;

  // Encodings from the specification, kept apart from the RTL header.
  localparam logic [1:0] S_UNKNOWN = 2'd0;
  localparam logic [1:0] S_CLOSED = 2'd1;
  localparam logic [1:0] S_OPEN = 2'd2;
  localparam logic [1:0] RES_UNKNOWN = 2'd0;
  localparam logic [1:0] RES_KNOWN = 2'd1;

  typedef struct packed {
    logic             live;
    logic [BA_W-1:0]  bank;
    logic [ROW_W-1:0] row;
    logic [1:0]       row_res;
  } slot_t;

  typedef struct packed {
    logic [1:0]       state;
    logic [ROW_W-1:0] row;
  } bank_t;

  logic                        clk;
  logic [      PEND_DEPTH-1:0] slot_live;
  logic [ PEND_DEPTH*BA_W-1:0] slot_bank_flat;
  logic [PEND_DEPTH*ROW_W-1:0] slot_row_flat;
  logic [    PEND_DEPTH*2-1:0] slot_row_res_flat;
  logic [         BANKS*2-1:0] bank_state_flat;
  logic [     BANKS*ROW_W-1:0] bank_row_flat;
  wire                         divergence_evt;
  wire  [            BA_W-1:0] divergence_bank;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  dcm_consistency #(
      .PEND_DEPTH(PEND_DEPTH),
      .BANKS     (BANKS),
      .BA_W      (BA_W),
      .ROW_W     (ROW_W)
  ) dut (
      .slot_live        (slot_live),
      .slot_bank_flat   (slot_bank_flat),
      .slot_row_flat    (slot_row_flat),
      .slot_row_res_flat(slot_row_res_flat),
      .bank_state_flat  (bank_state_flat),
      .bank_row_flat    (bank_row_flat),
      .divergence_evt   (divergence_evt),
      .divergence_bank  (divergence_bank)
  );

  int unsigned seed;
  int          checks = 0;
  int          errors = 0;
  int          cycle = 0;
  slot_t       slots                   [PEND_DEPTH];
  bank_t       banks                   [     BANKS];
  // Stimulus coverage, required complete at the end: why a slot diverged or
  // agreed (see slot_case), and cycles with two or more divergent banks.
  int          cov_case                [         7];
  int          cov_multi_bank = 0;
  int          cov_shared_bank_mix = 0;

  `define CHECK(NAME, GOT, EXP) \
    begin \
      checks++; \
      if ((GOT) !== (EXP)) begin \
        errors++; \
        if (errors <= MAX_ERRORS_SHOWN) \
          $display("ERROR cycle %0d: %s got 'h%0h expected 'h%0h", cycle, NAME, GOT, EXP); \
      end \
    end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("TEST FAILED: tb_dcm_consistency watchdog after %0d cycles", WATCHDOG_CYCLES);
    $fatal(1);
  end

  // The case of one slot: 0 not live, 1 CLOSED bank, 2 KNOWN row on an
  // UNKNOWN bank, 3 KNOWN row on an OPEN bank with another row (these three
  // diverge), 4 KNOWN row matching its OPEN bank, 5 UNKNOWN row on an OPEN
  // bank, 6 UNKNOWN row on an UNKNOWN bank (these agree).
  function automatic int slot_case(input slot_t slot);
    bank_t bank = banks[slot.bank];
    if (!slot.live) return 0;
    if (bank.state == S_CLOSED) return 1;
    if (slot.row_res == RES_KNOWN) begin
      if (bank.state == S_UNKNOWN) return 2;
      if (bank.row != slot.row) return 3;
      return 4;
    end
    return (bank.state == S_OPEN) ? 5 : 6;
  endfunction

  function automatic bit slot_diverges(input slot_t slot);
    int kind = slot_case(slot);
    return (kind >= 1) && (kind <= 3);
  endfunction

  task automatic apply();
    for (int slot = 0; slot < PEND_DEPTH; slot++) begin
      slot_live[slot]                  = slots[slot].live;
      slot_bank_flat[slot*BA_W+:BA_W]  = slots[slot].bank;
      slot_row_flat[slot*ROW_W+:ROW_W] = slots[slot].row;
      slot_row_res_flat[slot*2+:2]     = slots[slot].row_res;
    end
    for (int bank = 0; bank < BANKS; bank++) begin
      bank_state_flat[bank*2+:2]       = banks[bank].state;
      bank_row_flat[bank*ROW_W+:ROW_W] = banks[bank].row;
    end
  endtask

  // Drive the current slots and banks, then compare just before the edge.
  task automatic evaluate();
    logic             exp_evt = 1'b0;
    logic [ BA_W-1:0] exp_bank = '0;
    int               divergent_banks = 0;
    logic [BANKS-1:0] divergent_mask = '0;
    apply();
    #8;
    for (int slot = 0; slot < PEND_DEPTH; slot++) begin
      cov_case[slot_case(slots[slot])]++;
      if (slot_diverges(slots[slot])) divergent_mask[slots[slot].bank] = 1'b1;
    end
    for (int bank = BANKS - 1; bank >= 0; bank--) begin
      if (divergent_mask[bank]) begin
        exp_evt  = 1'b1;
        exp_bank = BA_W'(bank);
        divergent_banks++;
      end
    end
    if (divergent_banks > 1) cov_multi_bank++;
    `CHECK("divergence_evt", divergence_evt, exp_evt)
    if (exp_evt) `CHECK("divergence_bank", divergence_bank, exp_bank)
    @(posedge clk);
    cycle++;
    #1;
  endtask

  function automatic logic [ROW_W-1:0] random_row();
    return ROW_W'($urandom);
  endfunction

  // A quiet picture: every bank OPEN with a random row and no slot live.
  task automatic clear_picture();
    for (int bank = 0; bank < BANKS; bank++) banks[bank] = '{state: S_OPEN, row: random_row()};
    for (int slot = 0; slot < PEND_DEPTH; slot++)
      slots[slot] = '{live: 1'b0, bank: BA_W'($urandom), row: random_row(), row_res: RES_KNOWN};
  endtask

  // One live slot on one bank, in each of the six live cases, for every slot
  // and a spread of banks; a row differing in each single bit; and the same
  // pictures with the slot not live.
  task automatic directed_single();
    for (int slot = 0; slot < PEND_DEPTH; slot++) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        for (int kind = 1; kind <= 6; kind++) begin
          for (int live = 0; live < 2; live++) begin
            clear_picture();
            slots[slot].live = 1'(live);
            slots[slot].bank = BA_W'(bank);
            slots[slot].row_res = (kind <= 4 && kind != 1) ? RES_KNOWN : RES_UNKNOWN;
            if (kind == 1) begin
              banks[bank].state   = S_CLOSED;
              slots[slot].row_res = ($urandom_range(1, 0) == 0) ? RES_KNOWN : RES_UNKNOWN;
            end
            if ((kind == 2) || (kind == 6)) banks[bank].state = S_UNKNOWN;
            slots[slot].row = (kind == 3) ? ~banks[bank].row : banks[bank].row;
            evaluate();
          end
        end
      end
    end
    for (int bit_index = 0; bit_index < ROW_W; bit_index++) begin
      clear_picture();
      slots[0].live = 1'b1;
      slots[0].row  = banks[slots[0].bank].row ^ (ROW_W'(1) << bit_index);
      evaluate();
    end
  endtask

  // Several slots on one bank: all agreeing, then one of them with another
  // row, UNKNOWN rows mixed in, and the bank CLOSED under all of them.
  task automatic directed_shared_bank();
    for (int bank = 0; bank < BANKS; bank++) begin
      clear_picture();
      for (int slot = 0; slot < PEND_DEPTH; slot++) begin
        slots[slot].live = 1'b1;
        slots[slot].bank = BA_W'(bank);
        slots[slot].row = banks[bank].row;
        slots[slot].row_res = (slot % 3 == 0) ? RES_UNKNOWN : RES_KNOWN;
      end
      cov_shared_bank_mix++;
      evaluate();
      for (int odd_slot = 0; odd_slot < PEND_DEPTH; odd_slot++) begin
        slots[odd_slot].row = ~banks[bank].row;
        slots[odd_slot].row_res = RES_KNOWN;
        evaluate();
        slots[odd_slot].row = banks[bank].row;
      end
      banks[bank].state = S_UNKNOWN;
      evaluate();
      banks[bank].state = S_CLOSED;
      evaluate();
    end
  endtask

  // Divergent slots on several banks in an order unrelated to the slot
  // order: the lowest-numbered bank is reported.
  task automatic directed_lowest_bank();
    for (int low = 0; low < BANKS - 1; low++) begin
      for (int trial = 0; trial < 8; trial++) begin
        int low_slot;
        int high_slot;
        clear_picture();
        low_slot = $urandom_range(PEND_DEPTH - 1, 0);
        high_slot = (low_slot + $urandom_range(PEND_DEPTH - 1, 1)) % PEND_DEPTH;
        slots[low_slot].live = 1'b1;
        slots[low_slot].bank = BA_W'(low);
        slots[low_slot].row = ~banks[low].row;
        slots[high_slot].live = 1'b1;
        slots[high_slot].bank = BA_W'($urandom_range(BANKS - 1, low + 1));
        banks[slots[high_slot].bank].state = S_CLOSED;
        // An agreeing live slot on a bank below both.
        if (low > 0) begin
          int agree_slot = (high_slot + 1) % PEND_DEPTH;
          if (agree_slot != low_slot) begin
            slots[agree_slot].live = 1'b1;
            slots[agree_slot].bank = BA_W'($urandom_range(low - 1, 0));
            slots[agree_slot].row  = banks[slots[agree_slot].bank].row;
          end
        end
        evaluate();
      end
    end
  endtask

  // Random pictures biased towards agreement, so that single divergences and
  // their absence both occur often.
  task automatic random_phase();
    for (int index = 0; index < RANDOM_CYCLES; index++) begin
      int bank_span = $urandom_range(BANKS - 1, 0);
      for (int bank = 0; bank < BANKS; bank++) begin
        int pick = $urandom_range(9, 0);
        banks[bank].state = (pick < 6) ? S_OPEN : ((pick < 8) ? S_UNKNOWN : S_CLOSED);
        banks[bank].row = ($urandom_range(1, 0) == 0) ? ROW_W'($urandom_range(3, 0)) : random_row();
      end
      for (int slot = 0; slot < PEND_DEPTH; slot++) begin
        slots[slot].live = ($urandom_range(2, 0) != 0);
        slots[slot].bank = BA_W'($urandom_range(bank_span, 0));
        slots[slot].row_res = ($urandom_range(3, 0) == 0) ? RES_UNKNOWN : RES_KNOWN;
        slots[slot].row = ($urandom_range(4, 0) == 0) ? ROW_W'($urandom_range(3, 0)) :
            banks[slots[slot].bank].row;
      end
      evaluate();
    end
  endtask

  task automatic require_coverage();
    int missing = 0;
    for (int kind = 0; kind < 7; kind++) if (cov_case[kind] == 0) missing++;
    if (cov_multi_bank == 0) missing++;
    if (cov_shared_bank_mix == 0) missing++;
    `CHECK("stimulus coverage holes", missing, 0)
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    clear_picture();
    apply();
    @(posedge clk);
    #1;
    directed_single();
    directed_shared_bank();
    directed_lowest_bank();
    random_phase();
    require_coverage();
    if ((errors == 0) && (checks > 0)) begin
      $display("TEST PASSED: tb_dcm_consistency checks=%0d", checks);
      $finish;
    end else begin
      $display("TEST FAILED: tb_dcm_consistency errors=%0d checks=%0d", errors, checks);
      $fatal(1);
    end
  end

endmodule

// The check macro belongs to this bench only.
`undef CHECK
