// dra_bank_view_checker: a bank is never OPEN and UNKNOWN at once; each command
// moves the view as the specification's table says; BANK_OPEN only for a bank
// provably OPEN and never missed; the bank named is the lowest OPEN one.
module dra_bank_view_checker #(
    parameter int BANKS = 16
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     dev_reset,
    input logic                     applied,
    input logic                     cmd_act,
    input logic                     cmd_pre,
    input logic                     cmd_pall,
    input logic                     cmd_ref,
    input logic [$clog2(BANKS)-1:0] cmd_bank,
    input logic [        BANKS-1:0] bank_open,
    input logic [        BANKS-1:0] bank_unknown,
    input logic                     bank_open_evt,
    input logic [$clog2(BANKS)-1:0] open_bank
);

  // The next view written from the table, one row per command.
  logic [BANKS-1:0] expect_open;
  logic [BANKS-1:0] expect_unknown;
  always_comb begin
    expect_open    = bank_open;
    expect_unknown = bank_unknown;
    if (dev_reset || cmd_pall) begin
      expect_open    = '0;
      expect_unknown = '0;
    end else if (cmd_act) begin
      expect_open[cmd_bank]    = 1'b1;
      expect_unknown[cmd_bank] = 1'b0;
    end else if (cmd_pre) begin
      expect_open[cmd_bank]    = 1'b0;
      expect_unknown[cmd_bank] = 1'b0;
    end else if (cmd_ref) begin
      expect_unknown = bank_unknown | bank_open;
      expect_open    = '0;
    end
  end

  logic             past_rst_n;
  logic [BANKS-1:0] past_expect_open;
  logic [BANKS-1:0] past_expect_unknown;

  always_ff @(posedge clk) begin
    past_rst_n          <= rst_n;
    past_expect_open    <= expect_open;
    past_expect_unknown <= expect_unknown;
  end

  a_never_open_and_unknown :
  assert property (@(posedge clk) disable iff (!rst_n) (bank_open & bank_unknown) == '0)
  else $error("dra_bank_view: banks %b both OPEN and UNKNOWN", bank_open & bank_unknown);

  a_view_update :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_rst_n |-> (bank_open == past_expect_open) && (bank_unknown == past_expect_unknown))
  else
    $error(
        "dra_bank_view: view open %b unknown %b, expected %b %b",
        bank_open,
        bank_unknown,
        past_expect_open,
        past_expect_unknown
    );

  a_unknown_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
      !past_rst_n |-> (bank_open == '0) && (bank_unknown == '1))
  else $error("dra_bank_view: view after reset is not all UNKNOWN");

  a_bank_open_provable :
  assert property (@(posedge clk) disable iff (!rst_n)
      bank_open_evt |-> applied && cmd_ref && bank_open[open_bank])
  else $error("dra_bank_view: BANK_OPEN without a provably OPEN bank");

  a_bank_open_not_missed :
  assert property (@(posedge clk) disable iff (!rst_n)
      applied && cmd_ref && (bank_open != '0) |-> bank_open_evt)
  else $error("dra_bank_view: REFRESH with banks %b OPEN not flagged", bank_open);

  a_open_bank_lowest :
  assert property (@(posedge clk) disable iff (!rst_n)
      (bank_open != '0) |-> bank_open[open_bank] && ((bank_open & ((1 << open_bank) - 1)) == '0))
  else
    $error("dra_bank_view: open_bank %0d is not the lowest OPEN bank of %b", open_bank, bank_open);

  a_open_bank_zero :
  assert property (@(posedge clk) disable iff (!rst_n) (bank_open == '0) |-> open_bank == '0)
  else $error("dra_bank_view: open_bank %0d with no bank OPEN", open_bank);

  // Meaningful in a four-state simulator or on a netlist.
  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) past_rst_n |-> !$isunknown(
      {bank_open, bank_unknown, bank_open_evt, open_bank}
  ))
  else $error("dra_bank_view: unknown view or event after reset");

  c_bank_open_evt :
  cover property (@(posedge clk) disable iff (!rst_n) bank_open_evt);
  c_refresh_unknown_only :
  cover property (@(posedge clk) disable iff (!rst_n)
      applied && cmd_ref && (bank_open == '0) && (bank_unknown != '0));
  c_activate_unknown :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_act && bank_unknown[cmd_bank]);
  c_precharge_unknown :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_pre && bank_unknown[cmd_bank]);
  c_activate_open :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_act && bank_open[cmd_bank]);
  c_device_reset_closes :
  cover property (@(posedge clk) disable iff (!rst_n) dev_reset && (bank_open != '0));

endmodule

bind dra_bank_view dra_bank_view_checker #(.BANKS(BANKS)) u_dra_bank_view_checker (.*);
