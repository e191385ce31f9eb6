// dcm_cmd_decode: S0 input registers for every s_ddr_* pin and the command
// truth table applied to them. Produces one decoded command per cycle.
module dcm_cmd_decode #(
    parameter BA_W  = 4,
    parameter ROW_W = 16,
    parameter COL_W = 10
) (
    input  wire             clk,
    input  wire             s_ddr_reset_n,
    input  wire             s_ddr_cs_n,
    input  wire             s_ddr_ras_n,
    input  wire             s_ddr_cas_n,
    input  wire             s_ddr_we_n,
    input  wire [ BA_W-1:0] s_ddr_ba,
    input  wire [ROW_W-1:0] s_ddr_addr,
    input  wire             s_ddr_wrdata_en,
    input  wire             s_ddr_rddata_valid,
    output wire             dev_reset,
    output wire [      3:0] cmd_kind,
    output wire [ BA_W-1:0] cmd_bank,
    output wire [ROW_W-1:0] cmd_row,
    output wire [COL_W-1:0] cmd_col,
    output wire             cmd_mr0,
    output wire [      2:0] cmd_mode_bl,
    output wire [      3:0] cmd_mode_rl,
    output wire [      3:0] cmd_mode_wl,
    output wire             cmd_mode_reserved,
    output wire             wr_strobe,
    output wire             rd_strobe
);

  `include "dcm_defs.vh"

  // Control pins {cs_n, ras_n, cas_n, we_n} of each truth-table row.
  localparam CTL_W = 4;
  localparam CTL_NOP = 4'b0111;
  localparam CTL_ACTIVATE = 4'b0011;
  localparam CTL_READ = 4'b0101;
  localparam CTL_WRITE = 4'b0100;
  localparam CTL_PRECHARGE = 4'b0010;
  localparam CTL_REFRESH = 4'b0001;
  localparam CTL_MODE_WRITE = 4'b0000;
  localparam CTL_RESERVED = 4'b0110;

  // S0: every pin registered at every edge. No reset: each flop is rewritten
  // at every edge, also during monitor reset, so the first S1 cycle after a
  // late attach already sees the pins of the last reset edge.
  reg              s_ddr_reset_n_s0_reg;
  reg              s_ddr_cs_n_s0_reg;
  reg              s_ddr_ras_n_s0_reg;
  reg              s_ddr_cas_n_s0_reg;
  reg              s_ddr_we_n_s0_reg;
  reg  [ BA_W-1:0] s_ddr_ba_s0_reg;
  reg  [ROW_W-1:0] s_ddr_addr_s0_reg;
  reg              s_ddr_wrdata_en_s0_reg;
  reg              s_ddr_rddata_valid_s0_reg;

  wire [CTL_W-1:0] ctl_pins;
  reg  [CMD_W-1:0] cmd_kind_dec;
  wire             mode_bl_reserved;
  wire             mode_rl_reserved;
  wire             mode_wl_reserved;

  always @(posedge clk) begin
    s_ddr_reset_n_s0_reg      <= s_ddr_reset_n;
    s_ddr_cs_n_s0_reg         <= s_ddr_cs_n;
    s_ddr_ras_n_s0_reg        <= s_ddr_ras_n;
    s_ddr_cas_n_s0_reg        <= s_ddr_cas_n;
    s_ddr_we_n_s0_reg         <= s_ddr_we_n;
    s_ddr_ba_s0_reg           <= s_ddr_ba;
    s_ddr_addr_s0_reg         <= s_ddr_addr;
    s_ddr_wrdata_en_s0_reg    <= s_ddr_wrdata_en;
    s_ddr_rddata_valid_s0_reg <= s_ddr_rddata_valid;
  end

  assign dev_reset = !s_ddr_reset_n_s0_reg;
  assign ctl_pins  = {s_ddr_cs_n_s0_reg, s_ddr_ras_n_s0_reg, s_ddr_cas_n_s0_reg, s_ddr_we_n_s0_reg};

  // The truth table; chip select high and device reset both read as DESELECT.
  always @* begin
    cmd_kind_dec = CMD_DESELECT;
    if (!dev_reset) begin
      case (ctl_pins)
        CTL_NOP: cmd_kind_dec = CMD_NOP;
        CTL_ACTIVATE: cmd_kind_dec = CMD_ACTIVATE;
        CTL_READ: cmd_kind_dec = CMD_READ;
        CTL_WRITE: cmd_kind_dec = CMD_WRITE;
        CTL_PRECHARGE:
        cmd_kind_dec = s_ddr_addr_s0_reg[ADDR_PALL_BIT] ? CMD_PRECHARGE_ALL : CMD_PRECHARGE;
        CTL_REFRESH: cmd_kind_dec = CMD_REFRESH;
        CTL_MODE_WRITE: cmd_kind_dec = CMD_MODE_WRITE;
        CTL_RESERVED: cmd_kind_dec = CMD_RESERVED;
        default: cmd_kind_dec = CMD_DESELECT;
      endcase
    end
  end

  assign cmd_kind = cmd_kind_dec;
  assign cmd_bank = s_ddr_ba_s0_reg;
  assign cmd_row = s_ddr_addr_s0_reg;
  assign cmd_col = s_ddr_addr_s0_reg[COL_W-1:0];

  // Mode register 0 is the only one tracked; writes to the others are judged
  // for legality but carry no fields the monitor uses.
  assign cmd_mr0 = (cmd_kind_dec == CMD_MODE_WRITE) && (s_ddr_ba_s0_reg == {BA_W{1'b0}});
  assign cmd_mode_bl = s_ddr_addr_s0_reg[MR_BL_LSB+:BL_W];
  assign cmd_mode_rl = s_ddr_addr_s0_reg[MR_RL_LSB+:LAT_W];
  assign cmd_mode_wl = s_ddr_addr_s0_reg[MR_WL_LSB+:LAT_W];
  assign mode_bl_reserved = (cmd_mode_bl < BL_MIN) || (cmd_mode_bl > BL_MAX);
  assign mode_rl_reserved = (cmd_mode_rl < RL_MIN);
  assign mode_wl_reserved = (cmd_mode_wl < WL_MIN);
  assign cmd_mode_reserved = cmd_mr0 && (mode_bl_reserved || mode_rl_reserved || mode_wl_reserved);

  // Raw S0 strobes; the framer decides how to treat them during device reset.
  assign wr_strobe = s_ddr_wrdata_en_s0_reg;
  assign rd_strobe = s_ddr_rddata_valid_s0_reg;

endmodule
