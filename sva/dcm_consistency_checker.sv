// dcm_consistency_checker: the comparison of the two bank routes. The event
// fires exactly when a LIVE slot diverges, and the reported bank is the lowest
// bank holding a divergent slot (0 when none). The unit has no clock, so the
// checks are deferred immediate assertions on the settled values.
module dcm_consistency_checker #(
    parameter int PEND_DEPTH = 8,
    parameter int BANKS      = 16,
    parameter int BA_W       = 4,
    parameter int ROW_W      = 16
) (
    input logic [      PEND_DEPTH-1:0] slot_live,
    input logic [ PEND_DEPTH*BA_W-1:0] slot_bank_flat,
    input logic [PEND_DEPTH*ROW_W-1:0] slot_row_flat,
    input logic [    PEND_DEPTH*2-1:0] slot_row_res_flat,
    input logic [         BANKS*2-1:0] bank_state_flat,
    input logic [     BANKS*ROW_W-1:0] bank_row_flat,
    input logic                        divergence_evt,
    input logic [            BA_W-1:0] divergence_bank
);

  `include "dcm_defs.vh"

  // Divergence of slot s, written from the rule: a LIVE slot on a CLOSED
  // bank, or with a KNOWN row on a bank UNKNOWN or OPEN with another row.
  function automatic logic slot_diverges(input int slot_idx);
    logic [BA_W-1:0] bank;
    logic [BS_W-1:0] state;
    logic [ROW_W-1:0] row;
    logic known;
    bank  = slot_bank_flat[slot_idx*BA_W+:BA_W];
    state = bank_state_flat[bank*BS_W+:BS_W];
    row   = bank_row_flat[bank*ROW_W+:ROW_W];
    known = (slot_row_res_flat[slot_idx*RES_W+:RES_W] == RES_KNOWN);
    if (!slot_live[slot_idx]) return 1'b0;
    if (state == BS_CLOSED) return 1'b1;
    if (known && state == BS_UNKNOWN) return 1'b1;
    if (known && state == BS_OPEN && row != slot_row_flat[slot_idx*ROW_W+:ROW_W]) return 1'b1;
    return 1'b0;
  endfunction

  logic any_divergent;
  logic reported_bank_divergent;
  logic lower_bank_divergent;
  always_comb begin
    any_divergent = 1'b0;
    reported_bank_divergent = 1'b0;
    lower_bank_divergent = 1'b0;
    for (int slot_idx = 0; slot_idx < PEND_DEPTH; slot_idx++) begin
      if (slot_diverges(slot_idx)) begin
        any_divergent = 1'b1;
        if (slot_bank_flat[slot_idx*BA_W+:BA_W] == divergence_bank) reported_bank_divergent = 1'b1;
        if (slot_bank_flat[slot_idx*BA_W+:BA_W] < divergence_bank) lower_bank_divergent = 1'b1;
      end
    end
  end

  always_comb begin
    a_event_iff_divergent_slot :
    assert final (divergence_evt === any_divergent)
    else
      $error("divergence_evt %b, expected %b from the LIVE slots", divergence_evt, any_divergent);

    a_bank_zero_without_event :
    assert final (divergence_evt || divergence_bank === '0)
    else $error("divergence_bank %0d without a divergence event", divergence_bank);

    a_bank_has_divergent_slot :
    assert final (!divergence_evt || reported_bank_divergent)
    else $error("divergence_bank %0d holds no divergent LIVE slot", divergence_bank);

    a_bank_is_lowest :
    assert final (!divergence_evt || !lower_bank_divergent)
    else $error("a bank below divergence_bank %0d also diverges", divergence_bank);
  end

`ifndef SYNTHESIS
  // A two-valued proof has no X; only a simulator checks this one.
  wire inputs_known = !$isunknown({slot_live, slot_bank_flat, slot_row_flat, slot_row_res_flat});
  wire table_known = !$isunknown({bank_state_flat, bank_row_flat});
  wire outputs_known = !$isunknown({divergence_evt, divergence_bank});
  always_comb begin
    a_no_x_outputs :
    assert final (!(inputs_known && table_known) || outputs_known)
    else $error("divergence outputs hold X with known inputs");
  end
`endif

endmodule

bind dcm_consistency dcm_consistency_checker #(
    .PEND_DEPTH(PEND_DEPTH),
    .BANKS     (BANKS),
    .BA_W      (BA_W),
    .ROW_W     (ROW_W)
) u_dcm_consistency_checker (.*);
