// dcs_viol_fifo: the violation FIFO, a shift register whose entry 0 drives
// the m_viol_* stream directly; a record finding it full is dropped and
// reported as the overflow event, never silently.
module dcs_viol_fifo #(
    parameter VIOL_DEPTH = 4,
    parameter BA_W       = 4,
    parameter FIG_W      = 8,
    parameter TS_W       = 16,
    parameter OCC_W      = 3
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire [     14:0] s2_broken,
    input  wire [      3:0] s2_kind,
    input  wire [ BA_W-1:0] s2_bank,
    input  wire [FIG_W-1:0] s2_low_spacing,
    input  wire [ TS_W-1:0] s2_ts,
    output wire             m_viol_valid,
    input  wire             m_viol_ready,
    output wire [     14:0] m_viol_rules,
    output wire [      3:0] m_viol_kind,
    output wire [ BA_W-1:0] m_viol_bank,
    output wire [FIG_W-1:0] m_viol_spacing,
    output wire [ TS_W-1:0] m_viol_ts,
    output wire [OCC_W-1:0] viol_occupancy,
    output wire             overflow_evt
);

  `include "dcs_defs.vh"

  // Entry layout, low bits first: time stamp, spacing, bank, kind, rule mask.
  localparam TS_LSB = 0;
  localparam SPACING_LSB = TS_LSB + TS_W;
  localparam BANK_LSB = SPACING_LSB + FIG_W;
  localparam KIND_LSB = BANK_LSB + BA_W;
  localparam RULES_LSB = KIND_LSB + KIND_W;
  localparam ENTRY_W = RULES_LSB + RULES;

  localparam [ENTRY_W-1:0] ENTRY_ZERO = {ENTRY_W{1'b0}};
  localparam [OCC_W-1:0] OCC_ZERO = {OCC_W{1'b0}};
  localparam [OCC_W-1:0] OCC_ONE = {{(OCC_W - 1) {1'b0}}, 1'b1};

  // Entry i at [i*ENTRY_W +: ENTRY_W]; valid entries are 0 .. occupancy-1
  // and every empty entry holds 0.
  reg  [VIOL_DEPTH*ENTRY_W-1:0] entry_reg;
  reg  [        VIOL_DEPTH-1:0] valid_reg;
  reg  [             OCC_W-1:0] occ_reg;
  wire [VIOL_DEPTH*ENTRY_W-1:0] entry_shifted;
  wire [        VIOL_DEPTH-1:0] valid_shifted;
  wire [VIOL_DEPTH*ENTRY_W-1:0] entry_next;
  wire [        VIOL_DEPTH-1:0] valid_next;
  wire [        VIOL_DEPTH-1:0] write_here;
  wire [             OCC_W-1:0] occ_next;
  wire [           ENTRY_W-1:0] new_entry;
  wire                          pop;
  wire                          push_req;
  wire                          push;

  assign pop           = valid_reg[0] && m_viol_ready;
  assign push_req      = |s2_broken;
  // Full only if the last entry stays valid after this edge's transfer.
  assign push          = push_req && !valid_shifted[VIOL_DEPTH-1];
  assign new_entry     = {s2_broken, s2_kind, s2_bank, s2_low_spacing, s2_ts};

  // A transfer moves every entry down by one; an empty entry enters at the top.
  assign entry_shifted = pop ? {ENTRY_ZERO, entry_reg[VIOL_DEPTH*ENTRY_W-1:ENTRY_W]} : entry_reg;
  assign valid_shifted = pop ? {1'b0, valid_reg[VIOL_DEPTH-1:1]} : valid_reg;

  // The valid bits form a thermometer, so the lowest empty entry is the one
  // just above the last valid entry.
  genvar slot;
  generate
    for (slot = 0; slot < VIOL_DEPTH; slot = slot + 1) begin : g_slot
      if (slot == 0) begin : g_first
        assign write_here[slot] = push && !valid_shifted[slot];
      end else begin : g_rest
        assign write_here[slot] = push && !valid_shifted[slot] && valid_shifted[slot-1];
      end
      assign entry_next[slot*ENTRY_W+:ENTRY_W] = write_here[slot] ? new_entry
          : entry_shifted[slot*ENTRY_W+:ENTRY_W];
      assign valid_next[slot] = valid_shifted[slot] || write_here[slot];
    end
  endgenerate

  assign occ_next = (pop && !push) ? occ_reg - OCC_ONE : (push && !pop) ? occ_reg + OCC_ONE : occ_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      entry_reg <= {VIOL_DEPTH{ENTRY_ZERO}};
      valid_reg <= {VIOL_DEPTH{1'b0}};
      occ_reg   <= OCC_ZERO;
    end else begin
      entry_reg <= entry_next;
      valid_reg <= valid_next;
      occ_reg   <= occ_next;
    end
  end

  assign m_viol_valid   = valid_reg[0];
  assign m_viol_rules   = entry_reg[RULES_LSB+:RULES];
  assign m_viol_kind    = entry_reg[KIND_LSB+:KIND_W];
  assign m_viol_bank    = entry_reg[BANK_LSB+:BA_W];
  assign m_viol_spacing = entry_reg[SPACING_LSB+:FIG_W];
  assign m_viol_ts      = entry_reg[TS_LSB+:TS_W];
  assign viol_occupancy = occ_reg;
  assign overflow_evt   = push_req && valid_shifted[VIOL_DEPTH-1];

endmodule
