// dcs_viol_fifo_checker: bound assertions on the violation FIFO. Never over
// full, occupancy matches the entries, the stream holds while stalled, empty
// entries read 0, and a record is dropped exactly when no entry is free.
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
  logic [ENTRY_W-1:0] past_incoming;
  always_ff @(posedge clk) begin
    past_rst_n    <= rst_n;
    past_valid    <= m_viol_valid;
    past_ready    <= m_viol_ready;
    past_push_req <= (s2_broken != '0);
    past_overflow <= overflow_evt;
    past_occ      <= viol_occupancy;
    past_head     <= head;
    past_incoming <= incoming;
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

  // A push into an empty FIFO, or with the only record leaving, is the head.
  a_push_to_head :
  assert property (@(posedge clk) running && past_push
      && ((past_occ == '0) || ((past_occ == OCC_W'(1)) && past_pop))
      |-> head == past_incoming)
  else $error("dcs_viol_fifo: record pushed into an empty FIFO is not at the head");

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
