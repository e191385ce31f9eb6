// dcs_viol_fifo_checker: bound assertions on the violation FIFO. Never over
// full, occupancy matches the entries, the stream holds while stalled, empty
// entries read 0, a record is dropped exactly when no entry is free, and the
// head is the oldest record of a queue model kept here.
module dcs_viol_fifo_checker #(
    parameter int VIOL_DEPTH = 4,
    parameter int BA_W       = 4,
    parameter int FIG_W      = 8,
    parameter int TS_W       = 16,
    parameter int OCC_W      = 3
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [          14:0] s2_broken,
    input logic [           3:0] s2_kind,
    input logic [      BA_W-1:0] s2_bank,
    input logic [     FIG_W-1:0] s2_low_spacing,
    input logic [      TS_W-1:0] s2_ts,
    input logic                  m_viol_valid,
    input logic                  m_viol_ready,
    input logic [          14:0] m_viol_rules,
    input logic [           3:0] m_viol_kind,
    input logic [      BA_W-1:0] m_viol_bank,
    input logic [     FIG_W-1:0] m_viol_spacing,
    input logic [      TS_W-1:0] m_viol_ts,
    input logic [     OCC_W-1:0] viol_occupancy,
    input logic                  overflow_evt,
    input logic [VIOL_DEPTH-1:0] valid_reg
);

  localparam int ENTRY_W = 15 + 4 + BA_W + FIG_W + TS_W;

  logic [ENTRY_W-1:0] head;
  logic [ENTRY_W-1:0] incoming;
  assign head = {m_viol_rules, m_viol_kind, m_viol_bank, m_viol_spacing, m_viol_ts};
  assign incoming = {s2_broken, s2_kind, s2_bank, s2_low_spacing, s2_ts};

  logic               past_rst_n;
  logic               past_valid;
  logic               past_ready;
  logic               past_push_req;
  logic               past_overflow;
  logic [  OCC_W-1:0] past_occ;
  logic [ENTRY_W-1:0] past_head;
  always_ff @(posedge clk) begin
    past_rst_n    <= rst_n;
    past_valid    <= m_viol_valid;
    past_ready    <= m_viol_ready;
    past_push_req <= (s2_broken != '0);
    past_overflow <= overflow_evt;
    past_occ      <= viol_occupancy;
    past_head     <= head;
  end

  wire running = rst_n && past_rst_n;
  wire past_pop = past_valid && past_ready;
  wire past_push = past_push_req && !past_overflow;

  a_never_over_full :
  assert property (@(posedge clk) disable iff (!rst_n) viol_occupancy <= OCC_W'(VIOL_DEPTH))
  else $error("dcs_viol_fifo: occupancy %0d above %0d", viol_occupancy, VIOL_DEPTH);

  a_valid_iff_occupied :
  assert property (@(posedge clk) disable iff (!rst_n) m_viol_valid == (viol_occupancy != '0))
  else $error("dcs_viol_fifo: m_viol_valid %b with occupancy %0d", m_viol_valid, viol_occupancy);

  a_thermometer :
  assert property (@(posedge clk) disable iff (!rst_n)
      (valid_reg & (valid_reg + 1'b1)) == '0 && ($countones(
      valid_reg
  ) == viol_occupancy))
  else $error("dcs_viol_fifo: entries %b, occupancy %0d", valid_reg, viol_occupancy);

  a_occupancy_step :
  assert property (@(posedge clk) running
      |-> viol_occupancy == past_occ + OCC_W'(past_push) - OCC_W'(past_pop))
  else
    $error(
        "dcs_viol_fifo: occupancy %0d after %0d, push %b pop %b",
        viol_occupancy,
        past_occ,
        past_push,
        past_pop
    );

  a_overflow_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      overflow_evt == ((s2_broken != '0) && (viol_occupancy == OCC_W'(VIOL_DEPTH))
                       && !(m_viol_valid && m_viol_ready)))
  else $error("dcs_viol_fifo: overflow %b with occupancy %0d", overflow_evt, viol_occupancy);

  a_stall_holds :
  assert property (@(posedge clk) running && past_valid && !past_ready
      |-> m_viol_valid && (head == past_head))
  else $error("dcs_viol_fifo: stream changed while stalled");

  a_empty_reads_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !m_viol_valid |-> (head == '0))
  else $error("dcs_viol_fifo: m_viol_* fields not 0 while not valid");

  a_record_has_rule :
  assert property (@(posedge clk) disable iff (!rst_n) m_viol_valid |-> (m_viol_rules != '0))
  else $error("dcs_viol_fifo: a record with no rule");

  // Queue model, kept by the specification's order at each edge: a transfer
  // takes the oldest record, then a record finds the lowest free entry or is
  // dropped. The model's own count decides both, not the unit's.
  logic        [ENTRY_W-1:0] model_entry             [VIOL_DEPTH];
  int unsigned               model_count;
  logic        [ENTRY_W-1:0] model_entry_next        [VIOL_DEPTH];
  int unsigned               model_count_next;
  logic                      model_pop;
  logic                      model_drop;
  // Checker-only flag: the model is exact from the first reset edge on.
  /* verilator lint_off PROCASSINIT */
  logic                      model_reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_comb begin
    model_pop        = (model_count != 0) && m_viol_ready;
    model_count_next = model_count;
    for (int slot = 0; slot < VIOL_DEPTH; slot++) begin
      model_entry_next[slot] = model_entry[slot];
    end
    if (model_pop) begin
      for (int slot = 0; slot < VIOL_DEPTH - 1; slot++) begin
        model_entry_next[slot] = model_entry[slot+1];
      end
      model_entry_next[VIOL_DEPTH-1] = '0;
      model_count_next = model_count - 1;
    end
    model_drop = (s2_broken != '0) && (model_count_next == VIOL_DEPTH);
    if ((s2_broken != '0) && !model_drop) begin
      model_entry_next[model_count_next] = incoming;
      model_count_next = model_count_next + 1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_reset_seen <= 1'b1;
      model_count      <= 0;
      for (int slot = 0; slot < VIOL_DEPTH; slot++) begin
        model_entry[slot] <= '0;
      end
    end else begin
      model_count <= model_count_next;
      for (int slot = 0; slot < VIOL_DEPTH; slot++) begin
        model_entry[slot] <= model_entry_next[slot];
      end
    end
  end

  // The head is the model's oldest record in every cycle, so the record of
  // every transfer is checked in order, whatever the occupancy at its push.
  a_head_is_model :
  assert property (@(posedge clk) disable iff (!rst_n) model_reset_seen
      |-> (m_viol_valid == (model_count != 0)) && (head == model_entry[0]))
  else
    $error(
        "dcs_viol_fifo: head %h valid %b, model head %h of %0d records",
        head,
        m_viol_valid,
        model_entry[0],
        model_count
    );

  a_occupancy_is_model :
  assert property (@(posedge clk) disable iff (!rst_n) model_reset_seen
      |-> (int'(viol_occupancy) == model_count) && (overflow_evt == model_drop))
  else
    $error(
        "dcs_viol_fifo: occupancy %0d overflow %b, model %0d records, drop %b",
        viol_occupancy,
        overflow_evt,
        model_count,
        model_drop
    );

  // Meaningful in a four-state simulator or on a netlist; Verilator is
  // two-state and cannot produce an unknown value here.
  a_known_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n) past_rst_n |-> !$isunknown(
      {m_viol_valid, head, viol_occupancy, overflow_evt}
  ))
  else $error("dcs_viol_fifo: unknown stream output after reset");

  c_full :
  cover property (@(posedge clk) disable iff (!rst_n) viol_occupancy == OCC_W'(VIOL_DEPTH));
  c_overflow :
  cover property (@(posedge clk) disable iff (!rst_n) overflow_evt);
  c_push_pop_full :
  cover property (@(posedge clk) disable iff (!rst_n)
      (viol_occupancy == OCC_W'(VIOL_DEPTH)) && m_viol_ready && (s2_broken != '0));
  c_stall :
  cover property (@(posedge clk) disable iff (!rst_n) m_viol_valid && !m_viol_ready);

endmodule

bind dcs_viol_fifo dcs_viol_fifo_checker #(
    .VIOL_DEPTH(VIOL_DEPTH),
    .BA_W      (BA_W),
    .FIG_W     (FIG_W),
    .TS_W      (TS_W),
    .OCC_W     (OCC_W)
) u_dcs_viol_fifo_checker (.*);
