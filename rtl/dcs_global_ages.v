// dcs_global_ages: saturating ages since the last column command, READ,
// WRITE, REFRESH, MODE-WRITE and device reset release, the ACTIVATE history
// for RRD and FAW, and the banks of the last ACTIVATE, READ and WRITE.
module dcs_global_ages #(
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
    input  wire             cmd_ref,
    input  wire             cmd_mrw,
    output wire [FIG_W-1:0] last_act_age,
    output wire             last_act_wit,
    output wire [ BA_W-1:0] last_act_bank,
    output wire [FIG_W-1:0] rrd_age,
    output wire             rrd_wit,
    output wire [FIG_W-1:0] faw_age,
    output wire             faw_wit,
    output wire [FIG_W-1:0] last_col_age,
    output wire             last_col_wit,
    output wire [FIG_W-1:0] last_rd_age,
    output wire             last_rd_wit,
    output wire [ BA_W-1:0] last_rd_bank,
    output wire [FIG_W-1:0] last_wr_age,
    output wire             last_wr_wit,
    output wire [ BA_W-1:0] last_wr_bank,
    output wire [FIG_W-1:0] last_ref_age,
    output wire             last_ref_wit,
    output wire [FIG_W-1:0] last_mrw_age,
    output wire             last_mrw_wit,
    output wire [FIG_W-1:0] xpr_age,
    output wire             xpr_wit
);

  `include "dcs_defs.vh"

  localparam [FIG_W-1:0] AGE_ZERO = {FIG_W{1'b0}};
  localparam [FIG_W-1:0] AGE_ONE = {{(FIG_W - 1) {1'b0}}, 1'b1};
  localparam [FIG_W-1:0] AGE_MAX = {FIG_W{1'b1}};
  localparam [BA_W-1:0] BANK_ZERO = {BA_W{1'b0}};

  // Slots of the single global ages, each FIG_W wide in one vector.
  localparam SLOT_COL = 0;
  localparam SLOT_RD = 1;
  localparam SLOT_WR = 2;
  localparam SLOT_REF = 3;
  localparam SLOT_MRW = 4;
  localparam SLOTS = 5;

  reg  [   SLOTS*FIG_W-1:0] glob_age_reg;
  reg  [         SLOTS-1:0] glob_wit_reg;
  wire [   SLOTS*FIG_W-1:0] glob_age_next;
  wire [         SLOTS-1:0] glob_wit_next;
  wire [         SLOTS-1:0] glob_evt;
  // ACTIVATE history: entry 0 the newest, FAW_ACTS-1 the fourth most recent.
  reg  [FAW_ACTS*FIG_W-1:0] act_hist_age_reg;
  reg  [      FAW_ACTS-1:0] act_hist_wit_reg;
  reg  [FAW_ACTS*FIG_W-1:0] act_hist_age_next;
  reg  [      FAW_ACTS-1:0] act_hist_wit_next;
  // Age of the last ACTIVATE to a bank other than the last one activated.
  reg  [         FIG_W-1:0] act_other_age_reg;
  reg                       act_other_wit_reg;
  reg  [         FIG_W-1:0] act_other_age_next;
  reg                       act_other_wit_next;
  reg  [          BA_W-1:0] act_bank_reg;
  reg  [          BA_W-1:0] act_bank_next;
  reg  [          BA_W-1:0] rd_bank_reg;
  reg  [          BA_W-1:0] rd_bank_next;
  reg  [          BA_W-1:0] wr_bank_reg;
  reg  [          BA_W-1:0] wr_bank_next;
  reg  [         FIG_W-1:0] xpr_age_reg;
  reg                       xpr_wit_reg;
  reg  [         FIG_W-1:0] xpr_age_next;
  reg                       xpr_wit_next;
  // Every history age one cycle older, stopping at AGE_MAX.
  wire [FAW_ACTS*FIG_W-1:0] act_hist_older;
  wire [         FIG_W-1:0] act_other_older;
  wire                      act_other_bank;

  function [FIG_W-1:0] age_older;
    input [FIG_W-1:0] age;
    begin
      age_older = (age == AGE_MAX) ? AGE_MAX : age + AGE_ONE;
    end
  endfunction

  assign glob_evt[SLOT_COL] = cmd_rd || cmd_wr;
  assign glob_evt[SLOT_RD]  = cmd_rd;
  assign glob_evt[SLOT_WR]  = cmd_wr;
  assign glob_evt[SLOT_REF] = cmd_ref;
  assign glob_evt[SLOT_MRW] = cmd_mrw;

  // A device reset leaves no history behind it ("long ago", witnessed).
  genvar slot;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_glob
      assign glob_age_next[slot*FIG_W+:FIG_W] = dev_reset ? AGE_MAX
          : glob_evt[slot] ? AGE_ONE : age_older(
          glob_age_reg[slot*FIG_W+:FIG_W]
      );
    end
    for (slot = 0; slot < FAW_ACTS; slot = slot + 1) begin : g_hist
      assign act_hist_older[slot*FIG_W+:FIG_W] = age_older(act_hist_age_reg[slot*FIG_W+:FIG_W]);
    end
  endgenerate
  assign glob_wit_next   = glob_wit_reg | glob_evt | {SLOTS{dev_reset}};

  assign act_other_older = age_older(act_other_age_reg);
  // Until an ACTIVATE is seen the last bank is unknown, but then the history
  // and the other-bank age are equal lower bounds, so either choice is exact.
  assign act_other_bank  = (cmd_bank != act_bank_reg);

  always @* begin
    act_hist_age_next  = act_hist_older;
    act_hist_wit_next  = act_hist_wit_reg;
    act_other_age_next = act_other_older;
    act_other_wit_next = act_other_wit_reg;
    act_bank_next      = act_bank_reg;
    if (dev_reset) begin
      act_hist_age_next  = {FAW_ACTS{AGE_MAX}};
      act_hist_wit_next  = {FAW_ACTS{1'b1}};
      act_other_age_next = AGE_MAX;
      act_other_wit_next = 1'b1;
      act_bank_next      = BANK_ZERO;
    end else if (cmd_act) begin
      act_hist_age_next = {act_hist_older[(FAW_ACTS-1)*FIG_W-1:0], AGE_ONE};
      act_hist_wit_next = {act_hist_wit_reg[FAW_ACTS-2:0], 1'b1};
      if (act_other_bank) begin
        act_other_age_next = act_hist_older[FIG_W-1:0];
        act_other_wit_next = act_hist_wit_reg[0];
      end
      act_bank_next = cmd_bank;
    end
  end

  always @* begin
    rd_bank_next = rd_bank_reg;
    wr_bank_next = wr_bank_reg;
    if (dev_reset) begin
      rd_bank_next = BANK_ZERO;
      wr_bank_next = BANK_ZERO;
    end else begin
      if (cmd_rd) begin
        rd_bank_next = cmd_bank;
      end
      if (cmd_wr) begin
        wr_bank_next = cmd_bank;
      end
    end
  end

  // The release age counts from the first cycle out of device reset, which
  // holds it at 0, so a command in the release cycle itself has spacing 0.
  always @* begin
    xpr_age_next = age_older(xpr_age_reg);
    xpr_wit_next = xpr_wit_reg;
    if (dev_reset) begin
      xpr_age_next = AGE_ZERO;
      xpr_wit_next = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      glob_age_reg      <= {SLOTS{AGE_ZERO}};
      glob_wit_reg      <= {SLOTS{1'b0}};
      act_hist_age_reg  <= {FAW_ACTS{AGE_ZERO}};
      act_hist_wit_reg  <= {FAW_ACTS{1'b0}};
      act_other_age_reg <= AGE_ZERO;
      act_other_wit_reg <= 1'b0;
      act_bank_reg      <= BANK_ZERO;
      rd_bank_reg       <= BANK_ZERO;
      wr_bank_reg       <= BANK_ZERO;
      xpr_age_reg       <= AGE_ZERO;
      xpr_wit_reg       <= 1'b0;
    end else begin
      glob_age_reg      <= glob_age_next;
      glob_wit_reg      <= glob_wit_next;
      act_hist_age_reg  <= act_hist_age_next;
      act_hist_wit_reg  <= act_hist_wit_next;
      act_other_age_reg <= act_other_age_next;
      act_other_wit_reg <= act_other_wit_next;
      act_bank_reg      <= act_bank_next;
      rd_bank_reg       <= rd_bank_next;
      wr_bank_reg       <= wr_bank_next;
      xpr_age_reg       <= xpr_age_next;
      xpr_wit_reg       <= xpr_wit_next;
    end
  end

  assign last_act_age  = act_hist_age_reg[FIG_W-1:0];
  assign last_act_wit  = act_hist_wit_reg[0];
  assign last_act_bank = act_bank_reg;
  assign rrd_age       = act_other_bank ? act_hist_age_reg[FIG_W-1:0] : act_other_age_reg;
  assign rrd_wit       = act_other_bank ? act_hist_wit_reg[0] : act_other_wit_reg;
  assign faw_age       = act_hist_age_reg[(FAW_ACTS-1)*FIG_W+:FIG_W];
  assign faw_wit       = act_hist_wit_reg[FAW_ACTS-1];
  assign last_col_age  = glob_age_reg[SLOT_COL*FIG_W+:FIG_W];
  assign last_col_wit  = glob_wit_reg[SLOT_COL];
  assign last_rd_age   = glob_age_reg[SLOT_RD*FIG_W+:FIG_W];
  assign last_rd_wit   = glob_wit_reg[SLOT_RD];
  assign last_rd_bank  = rd_bank_reg;
  assign last_wr_age   = glob_age_reg[SLOT_WR*FIG_W+:FIG_W];
  assign last_wr_wit   = glob_wit_reg[SLOT_WR];
  assign last_wr_bank  = wr_bank_reg;
  assign last_ref_age  = glob_age_reg[SLOT_REF*FIG_W+:FIG_W];
  assign last_ref_wit  = glob_wit_reg[SLOT_REF];
  assign last_mrw_age  = glob_age_reg[SLOT_MRW*FIG_W+:FIG_W];
  assign last_mrw_wit  = glob_wit_reg[SLOT_MRW];
  assign xpr_age       = xpr_age_reg;
  assign xpr_wit       = xpr_wit_reg;

endmodule
