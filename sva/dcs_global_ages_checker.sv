// dcs_global_ages_checker: bound assertions on the global ages and the
// ACTIVATE history. Events restart ages at 1, a device reset saturates them
// and zeroes the release age, the history shifts on ACTIVATE and stays
// ordered, the RRD age follows the bank of the last ACTIVATE.
module dcs_global_ages_checker #(
    parameter int BA_W  = 4,
    parameter int FIG_W = 8
) (
    input logic               clk,
    input logic               rst_n,
    input logic               dev_reset,
    input logic [   BA_W-1:0] cmd_bank,
    input logic               cmd_act,
    input logic               cmd_rd,
    input logic               cmd_wr,
    input logic               cmd_ref,
    input logic               cmd_mrw,
    input logic [5*FIG_W-1:0] glob_age_reg,
    input logic [        4:0] glob_wit_reg,
    input logic [4*FIG_W-1:0] act_hist_age_reg,
    input logic [        3:0] act_hist_wit_reg,
    input logic [  FIG_W-1:0] act_other_age_reg,
    input logic               act_other_wit_reg,
    input logic [   BA_W-1:0] act_bank_reg,
    input logic [   BA_W-1:0] rd_bank_reg,
    input logic [   BA_W-1:0] wr_bank_reg,
    input logic [  FIG_W-1:0] xpr_age_reg,
    input logic               xpr_wit_reg,
    input logic [  FIG_W-1:0] rrd_age,
    input logic               rrd_wit,
    input logic [  FIG_W-1:0] faw_age,
    input logic               faw_wit
);

  localparam int SLOTS = 5;
  localparam int HIST = 4;
  localparam logic [FIG_W-1:0] AGE_MAX = '1;

  function automatic logic [FIG_W-1:0] older(input logic [FIG_W-1:0] age);
    return (age == AGE_MAX) ? AGE_MAX : age + FIG_W'(1);
  endfunction

  // Slot events in the unit's slot order: column, READ, WRITE, REFRESH, MODE-WRITE.
  logic [SLOTS-1:0] slot_evt;
  assign slot_evt = {cmd_mrw, cmd_ref, cmd_wr, cmd_rd, cmd_rd || cmd_wr};

  logic                   past_rst_n;
  logic                   past_dev_reset;
  logic                   past_act;
  logic                   past_rd;
  logic                   past_wr;
  logic [       BA_W-1:0] past_cmd_bank;
  logic [      SLOTS-1:0] past_slot_evt;
  logic [SLOTS*FIG_W-1:0] past_glob_age;
  logic [      SLOTS-1:0] past_glob_wit;
  logic [ HIST*FIG_W-1:0] past_hist_age;
  logic [       HIST-1:0] past_hist_wit;
  logic [      FIG_W-1:0] past_other_age;
  logic                   past_other_wit;
  logic [       BA_W-1:0] past_act_bank;
  logic [       BA_W-1:0] past_rd_bank;
  logic [       BA_W-1:0] past_wr_bank;
  logic [      FIG_W-1:0] past_xpr_age;
  logic                   past_xpr_wit;
  always_ff @(posedge clk) begin
    past_rst_n     <= rst_n;
    past_dev_reset <= dev_reset;
    past_act       <= cmd_act;
    past_rd        <= cmd_rd;
    past_wr        <= cmd_wr;
    past_cmd_bank  <= cmd_bank;
    past_slot_evt  <= slot_evt;
    past_glob_age  <= glob_age_reg;
    past_glob_wit  <= glob_wit_reg;
    past_hist_age  <= act_hist_age_reg;
    past_hist_wit  <= act_hist_wit_reg;
    past_other_age <= act_other_age_reg;
    past_other_wit <= act_other_wit_reg;
    past_act_bank  <= act_bank_reg;
    past_rd_bank   <= rd_bank_reg;
    past_wr_bank   <= wr_bank_reg;
    past_xpr_age   <= xpr_age_reg;
    past_xpr_wit   <= xpr_wit_reg;
  end

  wire stepping = rst_n && past_rst_n && !past_dev_reset;
  wire after_dev_reset = rst_n && past_rst_n && past_dev_reset;

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    a_slot_step :
    assert property (@(posedge clk) stepping
        |-> (glob_age_reg[slot*FIG_W+:FIG_W] == (past_slot_evt[slot] ? FIG_W'(1)
             : older(
        past_glob_age[slot*FIG_W+:FIG_W]
    ))) && (glob_wit_reg[slot] == (past_glob_wit[slot] || past_slot_evt[slot])))
    else $error("dcs_global_ages: global age %0d stepped wrongly", slot);
  end

  a_device_reset :
  assert property (@(posedge clk) after_dev_reset
      |-> (glob_age_reg == {SLOTS{AGE_MAX}}) && (&glob_wit_reg)
          && (act_hist_age_reg == {HIST{AGE_MAX}}) && (&act_hist_wit_reg)
          && (act_other_age_reg == AGE_MAX) && act_other_wit_reg
          && (xpr_age_reg == '0) && xpr_wit_reg)
  else $error("dcs_global_ages: history not cleared to long ago by a device reset");

  a_reset_clears :
  assert property (@(posedge clk) rst_n && !past_rst_n
      |-> (glob_wit_reg == '0) && (act_hist_wit_reg == '0) && !act_other_wit_reg && !xpr_wit_reg)
  else $error("dcs_global_ages: a witnessed bit survived the block reset");

  a_history_shift :
  assert property (@(posedge clk) stepping && past_act |-> (act_hist_age_reg == {older(
      past_hist_age[2*FIG_W+:FIG_W]
  ), older(
      past_hist_age[FIG_W+:FIG_W]
  ), older(
      past_hist_age[0+:FIG_W]
  ), FIG_W'(1)}) && (act_hist_wit_reg == {past_hist_wit[2:0], 1'b1}) &&
      (act_bank_reg == past_cmd_bank))
  else $error("dcs_global_ages: ACTIVATE history did not shift");

  a_history_ages :
  assert property (@(posedge clk) stepping && !past_act |-> (act_hist_age_reg == {older(
      past_hist_age[3*FIG_W+:FIG_W]
  ), older(
      past_hist_age[2*FIG_W+:FIG_W]
  ), older(
      past_hist_age[FIG_W+:FIG_W]
  ), older(
      past_hist_age[0+:FIG_W]
  )}) && (act_hist_wit_reg == past_hist_wit) && (act_bank_reg == past_act_bank))
  else $error("dcs_global_ages: ACTIVATE history changed without an ACTIVATE");

  a_other_bank_step :
  assert property (@(posedge clk) stepping
      |-> (act_other_age_reg == ((past_act && (past_cmd_bank != past_act_bank))
           ? older(
      past_hist_age[0+:FIG_W]
  ) : older(
      past_other_age
  ))) && (act_other_wit_reg ==
          ((past_act && (past_cmd_bank != past_act_bank)) ? past_hist_wit[0] : past_other_wit)))
  else $error("dcs_global_ages: other-bank ACTIVATE age stepped wrongly");

  a_banks_follow :
  assert property (@(posedge clk) stepping
      |-> (rd_bank_reg == (past_rd ? past_cmd_bank : past_rd_bank))
          && (wr_bank_reg == (past_wr ? past_cmd_bank : past_wr_bank)))
  else $error("dcs_global_ages: last READ or WRITE bank wrong");

  a_xpr_step :
  assert property (@(posedge clk) stepping |-> (xpr_age_reg == older(
      past_xpr_age
  )) && (xpr_wit_reg == past_xpr_wit))
  else $error("dcs_global_ages: release age stepped wrongly");

  // Older entries are never younger; the other-bank ACTIVATE is never newer
  // than the last one.
  a_history_ordered :
  assert property (@(posedge clk) disable iff (!rst_n)
      (act_hist_age_reg[FIG_W+:FIG_W] >= act_hist_age_reg[0+:FIG_W])
      && (act_hist_age_reg[2*FIG_W+:FIG_W] >= act_hist_age_reg[FIG_W+:FIG_W])
      && (act_hist_age_reg[3*FIG_W+:FIG_W] >= act_hist_age_reg[2*FIG_W+:FIG_W])
      && (act_other_age_reg >= act_hist_age_reg[0+:FIG_W]))
  else $error("dcs_global_ages: ACTIVATE history out of order");

  a_rrd_select :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cmd_bank != act_bank_reg)
      ? ((rrd_age == act_hist_age_reg[0+:FIG_W]) && (rrd_wit == act_hist_wit_reg[0]))
      : ((rrd_age == act_other_age_reg) && (rrd_wit == act_other_wit_reg)))
  else $error("dcs_global_ages: RRD age not the last ACTIVATE to another bank");

  a_faw_select :
  assert property (@(posedge clk) disable iff (!rst_n)
      (faw_age == act_hist_age_reg[3*FIG_W+:FIG_W]) && (faw_wit == act_hist_wit_reg[3]))
  else $error("dcs_global_ages: FAW age not the fourth most recent ACTIVATE");

  // Meaningful in a four-state simulator or on a netlist; Verilator is
  // two-state and cannot produce an unknown value here.
  a_known_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n) past_rst_n |-> !$isunknown(
      {
        glob_age_reg,
        glob_wit_reg,
        act_hist_age_reg,
        act_hist_wit_reg,
        act_other_age_reg,
        act_other_wit_reg,
        act_bank_reg,
        xpr_age_reg,
        xpr_wit_reg
      }
  ))
  else $error("dcs_global_ages: unknown history after reset");

  c_faw_witnessed :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_act && faw_wit && !dev_reset);
  c_rrd_same_bank :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_act && rrd_wit
                                                      && (cmd_bank == act_bank_reg));

endmodule

bind dcs_global_ages dcs_global_ages_checker #(
    .BA_W (BA_W),
    .FIG_W(FIG_W)
) u_dcs_global_ages_checker (.*);
