// dcm_mode_state_props: one-expression properties of the mode state for
// SymbiYosys: monitor reset leaves the mode UNKNOWN and the filter at the
// invalid word, the configuration path never changes the mode while a
// transaction stays live, and a mode in force has legal fields (the queue and
// the framer size windows from it). Each names the checker property it mirrors.
module dcm_mode_state_props (
    clk,
    rst_n,
    dev_reset,
    sync_stale_reg,
    cfg_prev_reg,
    cfg_accepted_reg,
    cfg_applied_reg,
    mr0_write_legal,
    cmd_mode_bl,
    cmd_mode_rl,
    cmd_mode_wl,
    mode_write_illegal,
    any_live_next,
    mode_res,
    mode_bl,
    mode_rl,
    mode_wl,
    cfg_change_pending
);

  // The stored words' width comes from the constants header, so the ports
  // are declared after it.
  `include "dcm_defs.vh"

  // Configuration word {valid, burst code, read latency, write latency}.
  localparam int CFG_W = 1 + BL_W + LAT_W + LAT_W;
  localparam int CFG_WL_LSB = 0;
  localparam int CFG_RL_LSB = CFG_WL_LSB + LAT_W;
  localparam int CFG_BL_LSB = CFG_RL_LSB + LAT_W;
  localparam int CFG_VALID_BIT = CFG_BL_LSB + BL_W;

  input logic clk;
  input logic rst_n;
  input logic dev_reset;
  input logic sync_stale_reg;
  input logic [CFG_W-1:0] cfg_prev_reg;
  input logic [CFG_W-1:0] cfg_accepted_reg;
  input logic [CFG_W-1:0] cfg_applied_reg;
  input logic mr0_write_legal;
  input logic [BL_W-1:0] cmd_mode_bl;
  input logic [LAT_W-1:0] cmd_mode_rl;
  input logic [LAT_W-1:0] cmd_mode_wl;
  input logic mode_write_illegal;
  input logic any_live_next;
  input logic [1:0] mode_res;
  input logic [2:0] mode_bl;
  input logic [3:0] mode_rl;
  input logic [3:0] mode_wl;
  input logic cfg_change_pending;

  localparam int MODE_W = RES_W + BL_W + LAT_W + LAT_W;
  // The mode an illegal mode write leaves: UNKNOWN with every field zero.
  localparam [MODE_W-1:0] MODE_UNKNOWN = {RES_UNKNOWN, BL_NONE, {LAT_W{1'b0}}, {LAT_W{1'b0}}};
  // The normalised invalid word.
  localparam [CFG_W-1:0] CFG_INVALID = '0;

  // Formal-only flops: the first cycle is a monitor reset, and the previous
  // cycle's values stand in for $past in one-expression properties.
  /* verilator lint_off PROCASSINIT */
  logic              init_reg = 1'b1;
  logic              past_chk_reg = 1'b0;
  logic              past_reset_reg = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic              past_cfg_only_reg;
  logic              past_illegal_reg;
  logic [MODE_W-1:0] past_mode_reg;

  wire  [MODE_W-1:0] mode = {mode_res, mode_bl, mode_rl, mode_wl};

  // A stored configuration word is all zeros or valid with legal fields.
  function automatic logic word_normalised(input logic [CFG_W-1:0] word);
    return (word == '0) || (word[CFG_VALID_BIT] && (word[CFG_BL_LSB+:BL_W] >= BL_MIN) &&
        (word[CFG_BL_LSB+:BL_W] <= BL_MAX) && (word[CFG_RL_LSB+:LAT_W] >= RL_MIN) &&
        (word[CFG_WL_LSB+:LAT_W] >= WL_MIN));
  endfunction

  // A cycle in which only the configuration path could move the mode and a
  // transaction stays live: no device reset, no legal register-0 write.
  always_ff @(posedge clk) begin
    init_reg          <= 1'b0;
    past_chk_reg      <= !init_reg && rst_n;
    past_reset_reg    <= !rst_n;
    past_cfg_only_reg <= !dev_reset && !mr0_write_legal && any_live_next;
    past_illegal_reg  <= mode_write_illegal;
    past_mode_reg     <= mode;
  end

  // Every flop starts unknown; the first edge is a monitor reset. The
  // synchronizer is not reset and stays free throughout.
  always_comb begin
    if (init_reg) assume (!rst_n);
  end

  // What the decoder and the bank tracker guarantee together (proved by
  // dcm_cmd_decode.sby, a_mr0_fields_legal): a legal register-0 write never
  // carries a reserved field value.
  always_comb begin
    assume (!mr0_write_legal || ((cmd_mode_bl >= BL_MIN) && (cmd_mode_bl <= BL_MAX) &&
        (cmd_mode_rl >= RL_MIN) && (cmd_mode_wl >= WL_MIN)));
  end

  // Mirrors a_cfg_held_while_live (and a_illegal_write_unknown for the one
  // change a mode write may make in such a cycle).
  a_cfg_held_while_live :
  assert property (@(posedge clk) !past_chk_reg || !past_cfg_only_reg ||
      (mode == (past_illegal_reg ? MODE_UNKNOWN : past_mode_reg)));

  // Mirrors a_reset_unknown: the filter's starting word is the reset value,
  // whatever the flops held before.
  a_reset_state :
  assert property (@(posedge clk) !past_reset_reg ||
      ((mode == MODE_UNKNOWN) && !cfg_change_pending && sync_stale_reg &&
      (cfg_prev_reg == CFG_INVALID) && (cfg_accepted_reg == CFG_INVALID) &&
      (cfg_applied_reg == CFG_INVALID)));

  // Mirrors a_word_normalised (on the stored words): what makes the next one
  // inductive. Holds from the first reset on, with no assumption on the
  // flops' power-up values.
  a_words_normalised :
  assert property (@(posedge clk) init_reg || (word_normalised(
      cfg_prev_reg
  ) && word_normalised(
      cfg_accepted_reg
  )));

  // Mirrors a_mode_fields_legal, a_res_encoding and a_unknown_fields_zero: a
  // mode in force has a legal burst code and latencies, an UNKNOWN one has
  // zero fields. The queue sizes windows from it with no guard of its own.
  a_mode_fields_legal :
  assert property (@(posedge clk) init_reg ||
      ((mode_res == RES_UNKNOWN) ? ((mode_bl == BL_NONE) && (mode_rl == 4'd0) &&
      (mode_wl == 4'd0)) : (((mode_res == RES_KNOWN) || (mode_res == RES_CONFIG)) && (mode_bl >= BL_MIN) && (mode_bl <= BL_MAX) &&
      (mode_rl >= RL_MIN) && (mode_wl >= WL_MIN))));

endmodule

bind dcm_mode_state dcm_mode_state_props u_dcm_mode_state_props (.*);
