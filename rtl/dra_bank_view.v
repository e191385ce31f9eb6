// dra_bank_view: the auditor's own open-bank view, UNKNOWN, CLOSED or OPEN per
// bank, from ACTIVATE, PRECHARGE, PRECHARGE-ALL, REFRESH and device reset, and
// the judgement of a REFRESH while a bank is provably OPEN.
module dra_bank_view #(
    parameter BANKS = 16
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     dev_reset,
    input  wire                     applied,
    input  wire                     cmd_act,
    input  wire                     cmd_pre,
    input  wire                     cmd_pall,
    input  wire                     cmd_ref,
    input  wire [$clog2(BANKS)-1:0] cmd_bank,
    output wire [        BANKS-1:0] bank_open,
    output wire [        BANKS-1:0] bank_unknown,
    output wire                     bank_open_evt,
    output wire [$clog2(BANKS)-1:0] open_bank
);

  localparam BA_W = $clog2(BANKS);
  localparam [BANKS-1:0] NO_BANKS = {BANKS{1'b0}};
  localparam [BANKS-1:0] ALL_BANKS = {BANKS{1'b1}};
  localparam [BANKS-1:0] BANK_ONE = {{(BANKS - 1) {1'b0}}, 1'b1};

  // Two flops per bank: OPEN, UNKNOWN, or neither (CLOSED); never both.
  reg     [BANKS-1:0] open_reg;
  reg     [BANKS-1:0] unknown_reg;
  reg     [BANKS-1:0] open_next;
  reg     [BANKS-1:0] unknown_next;
  wire    [BANKS-1:0] cmd_bank_mask;
  reg     [ BA_W-1:0] lowest_open;
  integer             bank;

  assign cmd_bank_mask = BANK_ONE << cmd_bank;

  // A REFRESH to an open bank leaves that bank in a state the device does not
  // define, so it becomes UNKNOWN rather than either guess.
  always @* begin
    open_next    = open_reg;
    unknown_next = unknown_reg;
    if (dev_reset || cmd_pall) begin
      open_next    = NO_BANKS;
      unknown_next = NO_BANKS;
    end else if (cmd_act) begin
      open_next    = open_reg | cmd_bank_mask;
      unknown_next = unknown_reg & ~cmd_bank_mask;
    end else if (cmd_pre) begin
      open_next    = open_reg & ~cmd_bank_mask;
      unknown_next = unknown_reg & ~cmd_bank_mask;
    end else if (cmd_ref) begin
      open_next    = NO_BANKS;
      unknown_next = unknown_reg | open_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      open_reg    <= NO_BANKS;
      unknown_reg <= ALL_BANKS;
    end else begin
      open_reg    <= open_next;
      unknown_reg <= unknown_next;
    end
  end

  // Lowest-numbered OPEN bank: the one the first-error capture names.
  always @* begin
    lowest_open = {BA_W{1'b0}};
    for (bank = BANKS - 1; bank >= 0; bank = bank - 1) begin
      if (open_reg[bank]) begin
        lowest_open = bank[BA_W-1:0];
      end
    end
  end

  assign bank_open     = open_reg;
  assign bank_unknown  = unknown_reg;
  assign bank_open_evt = applied && cmd_ref && (open_reg != NO_BANKS);
  assign open_bank     = lowest_open;

endmodule
