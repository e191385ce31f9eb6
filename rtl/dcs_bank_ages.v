// dcs_bank_ages: per bank the saturating ages since its last ACTIVATE,
// PRECHARGE (PRECHARGE-ALL included), READ and WRITE, each with a witnessed
// bit, and the lookup of the command's bank.
module dcs_bank_ages #(
    parameter BANKS = 16,
    parameter BA_W  = 4,
    parameter FIG_W = 8
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             dev_reset,
    input  wire [ BA_W-1:0] cmd_bank,
    input  wire             cmd_act,
    input  wire             cmd_rd,
    input  wire             cmd_wr,
    input  wire             cmd_pre,
    input  wire             cmd_pall,
    output wire [FIG_W-1:0] bank_act_age,
    output wire             bank_act_wit,
    output wire [FIG_W-1:0] bank_pre_age,
    output wire             bank_pre_wit,
    output wire [FIG_W-1:0] bank_rd_age,
    output wire             bank_rd_wit,
    output wire [FIG_W-1:0] bank_wr_age,
    output wire             bank_wr_wit
);

  `include "dcs_defs.vh"

  localparam [FIG_W-1:0] AGE_ZERO = {FIG_W{1'b0}};
  localparam [FIG_W-1:0] AGE_ONE = {{(FIG_W - 1) {1'b0}}, 1'b1};
  localparam [FIG_W-1:0] AGE_MAX = {FIG_W{1'b1}};

  // Bank b's age at bits [b*FIG_W +: FIG_W], its witnessed bit at bit b.
  reg  [BANKS*FIG_W-1:0] act_age_reg;
  reg  [BANKS*FIG_W-1:0] pre_age_reg;
  reg  [BANKS*FIG_W-1:0] rd_age_reg;
  reg  [BANKS*FIG_W-1:0] wr_age_reg;
  reg  [      BANKS-1:0] act_wit_reg;
  reg  [      BANKS-1:0] pre_wit_reg;
  reg  [      BANKS-1:0] rd_wit_reg;
  reg  [      BANKS-1:0] wr_wit_reg;
  wire [BANKS*FIG_W-1:0] act_age_next;
  wire [BANKS*FIG_W-1:0] pre_age_next;
  wire [BANKS*FIG_W-1:0] rd_age_next;
  wire [BANKS*FIG_W-1:0] wr_age_next;
  wire [      BANKS-1:0] act_wit_next;
  wire [      BANKS-1:0] pre_wit_next;
  wire [      BANKS-1:0] rd_wit_next;
  wire [      BANKS-1:0] wr_wit_next;
  // Events of this cycle's command, one bit per bank.
  wire [      BANKS-1:0] bank_hit;
  wire [      BANKS-1:0] act_evt;
  wire [      BANKS-1:0] pre_evt;
  wire [      BANKS-1:0] rd_evt;
  wire [      BANKS-1:0] wr_evt;

  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      assign bank_hit[bank] = (cmd_bank == bank);
      assign act_evt[bank] = cmd_act && bank_hit[bank];
      assign pre_evt[bank] = (cmd_pre && bank_hit[bank]) || cmd_pall;
      assign rd_evt[bank] = cmd_rd && bank_hit[bank];
      assign wr_evt[bank] = cmd_wr && bank_hit[bank];

      // A device reset leaves no history behind it ("long ago", witnessed);
      // otherwise an event restarts its age at 1 and the rest keep counting
      // up to AGE_MAX, the largest figure, where every rule is decided.
      assign act_age_next[bank*FIG_W+:FIG_W] = dev_reset ? AGE_MAX
          : act_evt[bank] ? AGE_ONE
          : (act_age_reg[bank*FIG_W+:FIG_W] == AGE_MAX) ? AGE_MAX
          : act_age_reg[bank*FIG_W+:FIG_W] + AGE_ONE;
      assign pre_age_next[bank*FIG_W+:FIG_W] = dev_reset ? AGE_MAX
          : pre_evt[bank] ? AGE_ONE
          : (pre_age_reg[bank*FIG_W+:FIG_W] == AGE_MAX) ? AGE_MAX
          : pre_age_reg[bank*FIG_W+:FIG_W] + AGE_ONE;
      assign rd_age_next[bank*FIG_W+:FIG_W] = dev_reset ? AGE_MAX
          : rd_evt[bank] ? AGE_ONE
          : (rd_age_reg[bank*FIG_W+:FIG_W] == AGE_MAX) ? AGE_MAX
          : rd_age_reg[bank*FIG_W+:FIG_W] + AGE_ONE;
      assign wr_age_next[bank*FIG_W+:FIG_W] = dev_reset ? AGE_MAX
          : wr_evt[bank] ? AGE_ONE
          : (wr_age_reg[bank*FIG_W+:FIG_W] == AGE_MAX) ? AGE_MAX
          : wr_age_reg[bank*FIG_W+:FIG_W] + AGE_ONE;
    end
  endgenerate

  // Witnessed only by seeing the event or a device reset; never by default.
  assign act_wit_next = act_wit_reg | act_evt | {BANKS{dev_reset}};
  assign pre_wit_next = pre_wit_reg | pre_evt | {BANKS{dev_reset}};
  assign rd_wit_next  = rd_wit_reg | rd_evt | {BANKS{dev_reset}};
  assign wr_wit_next  = wr_wit_reg | wr_evt | {BANKS{dev_reset}};

  always @(posedge clk) begin
    if (!rst_n) begin
      act_age_reg <= {BANKS{AGE_ZERO}};
      pre_age_reg <= {BANKS{AGE_ZERO}};
      rd_age_reg  <= {BANKS{AGE_ZERO}};
      wr_age_reg  <= {BANKS{AGE_ZERO}};
      act_wit_reg <= {BANKS{1'b0}};
      pre_wit_reg <= {BANKS{1'b0}};
      rd_wit_reg  <= {BANKS{1'b0}};
      wr_wit_reg  <= {BANKS{1'b0}};
    end else begin
      act_age_reg <= act_age_next;
      pre_age_reg <= pre_age_next;
      rd_age_reg  <= rd_age_next;
      wr_age_reg  <= wr_age_next;
      act_wit_reg <= act_wit_next;
      pre_wit_reg <= pre_wit_next;
      rd_wit_reg  <= rd_wit_next;
      wr_wit_reg  <= wr_wit_next;
    end
  end

  assign bank_act_age = act_age_reg[cmd_bank*FIG_W+:FIG_W];
  assign bank_act_wit = act_wit_reg[cmd_bank];
  assign bank_pre_age = pre_age_reg[cmd_bank*FIG_W+:FIG_W];
  assign bank_pre_wit = pre_wit_reg[cmd_bank];
  assign bank_rd_age  = rd_age_reg[cmd_bank*FIG_W+:FIG_W];
  assign bank_rd_wit  = rd_wit_reg[cmd_bank];
  assign bank_wr_age  = wr_age_reg[cmd_bank*FIG_W+:FIG_W];
  assign bank_wr_wit  = wr_wit_reg[cmd_bank];

endmodule
