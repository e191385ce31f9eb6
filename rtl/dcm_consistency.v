// dcm_consistency: the transaction route. Derives "bank open, with which row"
// from the live slots alone and compares it with the bank tracker every cycle.
module dcm_consistency #(
    parameter PEND_DEPTH = 8,
    parameter BANKS      = 16,
    parameter BA_W       = 4,
    parameter ROW_W      = 16
) (
    input  wire [      PEND_DEPTH-1:0] slot_live,
    input  wire [ PEND_DEPTH*BA_W-1:0] slot_bank_flat,
    input  wire [PEND_DEPTH*ROW_W-1:0] slot_row_flat,
    input  wire [    PEND_DEPTH*2-1:0] slot_row_res_flat,
    input  wire [         BANKS*2-1:0] bank_state_flat,
    input  wire [     BANKS*ROW_W-1:0] bank_row_flat,
    output wire                        divergence_evt,
    output wire [            BA_W-1:0] divergence_bank
);

  `include "dcm_defs.vh"

  // Array views of the event route's table, for the per-slot lookups.
  wire [BS_W-1:0] bank_state_arr[0:BANKS-1];
  wire [ROW_W-1:0] bank_row_arr[0:BANKS-1];

  // slot_diverge[s]: LIVE slot s disagrees with the table entry of its bank.
  // slot_on_bank[b*PEND_DEPTH+s]: slot s addresses bank b.
  wire [PEND_DEPTH-1:0] slot_diverge;
  wire [PEND_DEPTH*BANKS-1:0] slot_on_bank;
  // bank_diverge[b]: some divergent slot addresses bank b; bank_lowest is the
  // lowest such bank, one-hot.
  wire [BANKS-1:0] bank_diverge;
  wire [BANKS-1:0] bank_lowest;

  genvar bank_gen;
  genvar slot_gen;
  genvar bit_gen;
  generate
    for (bank_gen = 0; bank_gen < BANKS; bank_gen = bank_gen + 1) begin : g_bank_view
      assign bank_state_arr[bank_gen] = bank_state_flat[bank_gen*BS_W+:BS_W];
      assign bank_row_arr[bank_gen]   = bank_row_flat[bank_gen*ROW_W+:ROW_W];
    end

    // Per slot, in parallel: look up its bank and judge it. A slot with an
    // UNKNOWN row agrees with an OPEN or UNKNOWN bank; a known row needs the
    // bank OPEN with that same row; no live access may sit on a CLOSED bank.
    for (slot_gen = 0; slot_gen < PEND_DEPTH; slot_gen = slot_gen + 1) begin : g_slot
      wire [ BA_W-1:0] slot_bank = slot_bank_flat[slot_gen*BA_W+:BA_W];
      wire [ROW_W-1:0] slot_row = slot_row_flat[slot_gen*ROW_W+:ROW_W];
      wire             row_known = (slot_row_res_flat[slot_gen*RES_W+:RES_W] == RES_KNOWN);
      wire [ BS_W-1:0] table_state = bank_state_arr[slot_bank];
      wire [ROW_W-1:0] table_row = bank_row_arr[slot_bank];
      wire             table_closed = (table_state == BS_CLOSED);
      wire             table_unknown = (table_state == BS_UNKNOWN);
      wire             table_other_row = (table_state == BS_OPEN) && (table_row != slot_row);
      assign slot_diverge[slot_gen] = slot_live[slot_gen] &&
          (table_closed || (row_known && (table_unknown || table_other_row)));
      for (bank_gen = 0; bank_gen < BANKS; bank_gen = bank_gen + 1) begin : g_on_bank
        localparam [BA_W-1:0] BANK_ID = bank_gen;
        assign slot_on_bank[bank_gen*PEND_DEPTH+slot_gen] = (slot_bank == BANK_ID);
      end
    end

    // Per bank, in parallel: OR over its divergent slots, then "no lower bank
    // diverges" as one reduction per bank rather than a ripple.
    for (bank_gen = 0; bank_gen < BANKS; bank_gen = bank_gen + 1) begin : g_bank
      assign bank_diverge[bank_gen] =
          |(slot_diverge & slot_on_bank[bank_gen*PEND_DEPTH+:PEND_DEPTH]);
      if (bank_gen == 0) begin : g_first
        assign bank_lowest[bank_gen] = bank_diverge[bank_gen];
      end else begin : g_later
        assign bank_lowest[bank_gen] = bank_diverge[bank_gen] && !(|bank_diverge[bank_gen-1:0]);
      end
    end

    // One-hot to binary: bit k of the bank number is the OR of the banks
    // whose number has bit k set. All zero when nothing diverges.
    for (bit_gen = 0; bit_gen < BA_W; bit_gen = bit_gen + 1) begin : g_encode
      wire [BANKS-1:0] banks_with_bit;
      for (bank_gen = 0; bank_gen < BANKS; bank_gen = bank_gen + 1) begin : g_term
        localparam [BA_W-1:0] BANK_ID = bank_gen;
        assign banks_with_bit[bank_gen] = bank_lowest[bank_gen] && BANK_ID[bit_gen];
      end
      assign divergence_bank[bit_gen] = |banks_with_bit;
    end
  endgenerate

  assign divergence_evt = |slot_diverge;

endmodule
