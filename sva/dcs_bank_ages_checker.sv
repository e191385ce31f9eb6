// dcs_bank_ages_checker: bound assertions on the per-bank ages. An event
// restarts its age at 1, a device reset saturates every age, other ages step
// by one and stop at AGE_MAX; witnessed bits only rise; lookups are exact.
module dcs_bank_ages_checker #(
    parameter int BANKS = 16,
    parameter int BA_W  = 4,
    parameter int FIG_W = 8
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   dev_reset,
    input logic [       BA_W-1:0] cmd_bank,
    input logic                   cmd_act,
    input logic                   cmd_rd,
    input logic                   cmd_wr,
    input logic                   cmd_pre,
    input logic                   cmd_pall,
    input logic [BANKS*FIG_W-1:0] act_age_reg,
    input logic [BANKS*FIG_W-1:0] pre_age_reg,
    input logic [BANKS*FIG_W-1:0] rd_age_reg,
    input logic [BANKS*FIG_W-1:0] wr_age_reg,
    input logic [      BANKS-1:0] act_wit_reg,
    input logic [      BANKS-1:0] pre_wit_reg,
    input logic [      BANKS-1:0] rd_wit_reg,
    input logic [      BANKS-1:0] wr_wit_reg,
    input logic [      FIG_W-1:0] bank_act_age,
    input logic                   bank_act_wit,
    input logic [      FIG_W-1:0] bank_pre_age,
    input logic                   bank_pre_wit,
    input logic [      FIG_W-1:0] bank_rd_age,
    input logic                   bank_rd_wit,
    input logic [      FIG_W-1:0] bank_wr_age,
    input logic                   bank_wr_wit
);

  localparam int KINDS = 4;
  localparam logic [FIG_W-1:0] AGE_MAX = '1;

  // The four age tables side by side: kind k of bank b at [(k*BANKS+b)*FIG_W].
  logic [KINDS*BANKS*FIG_W-1:0] age_all;
  logic [      KINDS*BANKS-1:0] wit_all;
  logic [      KINDS*BANKS-1:0] evt_all;
  assign age_all = {wr_age_reg, rd_age_reg, pre_age_reg, act_age_reg};
  assign wit_all = {wr_wit_reg, rd_wit_reg, pre_wit_reg, act_wit_reg};

  // Events rebuilt from the command flags, independently of the unit's own.
  always_comb begin
    evt_all = '0;
    for (int bank = 0; bank < BANKS; bank++) begin
      evt_all[0*BANKS+bank] = cmd_act && (cmd_bank == BA_W'(bank));
      evt_all[1*BANKS+bank] = cmd_pall || (cmd_pre && (cmd_bank == BA_W'(bank)));
      evt_all[2*BANKS+bank] = cmd_rd && (cmd_bank == BA_W'(bank));
      evt_all[3*BANKS+bank] = cmd_wr && (cmd_bank == BA_W'(bank));
    end
  end

  // Values at the previous edge.
  logic                         past_rst_n;
  logic                         past_dev_reset;
  logic [KINDS*BANKS*FIG_W-1:0] past_age_all;
  logic [      KINDS*BANKS-1:0] past_wit_all;
  logic [      KINDS*BANKS-1:0] past_evt_all;
  always_ff @(posedge clk) begin
    past_rst_n     <= rst_n;
    past_dev_reset <= dev_reset;
    past_age_all   <= age_all;
    past_wit_all   <= wit_all;
    past_evt_all   <= evt_all;
  end

  wire stepping = rst_n && past_rst_n;

  for (genvar entry = 0; entry < KINDS * BANKS; entry++) begin : g_entry
    a_reset_clears :
    assert property (@(posedge clk) rst_n && !past_rst_n
        |-> (age_all[entry*FIG_W+:FIG_W] == '0) && !wit_all[entry])
    else $error("dcs_bank_ages: age %0d not 0 and unwitnessed after reset", entry);

    a_device_reset :
    assert property (@(posedge clk) stepping && past_dev_reset
        |-> (age_all[entry*FIG_W+:FIG_W] == AGE_MAX) && wit_all[entry])
    else $error("dcs_bank_ages: age %0d not saturated after a device reset", entry);

    a_event_restarts :
    assert property (@(posedge clk) stepping && !past_dev_reset && past_evt_all[entry]
        |-> (age_all[entry*FIG_W+:FIG_W] == FIG_W'(1)) && wit_all[entry])
    else
      $error("dcs_bank_ages: age %0d is %0d after its event", entry, age_all[entry*FIG_W+:FIG_W]);

    a_age_steps :
    assert property (@(posedge clk) stepping && !past_dev_reset && !past_evt_all[entry]
        |-> (age_all[entry*FIG_W+:FIG_W] == ((past_age_all[entry*FIG_W+:FIG_W] == AGE_MAX)
             ? AGE_MAX : past_age_all[entry*FIG_W+:FIG_W] + FIG_W'(1)))
            && (wit_all[entry] == past_wit_all[entry]))
    else
      $error(
          "dcs_bank_ages: age %0d went from %0d to %0d without its event",
          entry,
          past_age_all[entry*FIG_W+:FIG_W],
          age_all[entry*FIG_W+:FIG_W]
      );

    a_witnessed_nonzero :
    assert property (@(posedge clk) disable iff (!rst_n)
        wit_all[entry] |-> age_all[entry*FIG_W+:FIG_W] != '0)
    else $error("dcs_bank_ages: witnessed age %0d is 0", entry);
  end

  a_lookup :
  assert property (@(posedge clk) disable iff (!rst_n)
      (bank_act_age == act_age_reg[cmd_bank*FIG_W+:FIG_W]) && (bank_act_wit == act_wit_reg[cmd_bank])
      && (bank_pre_age == pre_age_reg[cmd_bank*FIG_W+:FIG_W]) && (bank_pre_wit == pre_wit_reg[cmd_bank])
      && (bank_rd_age == rd_age_reg[cmd_bank*FIG_W+:FIG_W]) && (bank_rd_wit == rd_wit_reg[cmd_bank])
      && (bank_wr_age == wr_age_reg[cmd_bank*FIG_W+:FIG_W]) && (bank_wr_wit == wr_wit_reg[cmd_bank]))
  else $error("dcs_bank_ages: lookup of bank %0d differs from its table entry", cmd_bank);

  // Meaningful in a four-state simulator or on a netlist; Verilator is
  // two-state and cannot produce an unknown value here.
  a_known_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n) past_rst_n |-> !$isunknown(
      {age_all, wit_all}
  ))
  else $error("dcs_bank_ages: unknown age or witnessed bit after reset");

  c_saturated :
  cover property (@(posedge clk) disable iff (!rst_n) !dev_reset && bank_act_wit
                                                      && (bank_act_age == AGE_MAX));
  c_pall_all_banks :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_pall && (&pre_wit_reg));

endmodule

bind dcs_bank_ages dcs_bank_ages_checker #(
    .BANKS(BANKS),
    .BA_W (BA_W),
    .FIG_W(FIG_W)
) u_dcs_bank_ages_checker (.*);
