// dcm_mode_state_checker: mode-state invariants, bound into every dcm_mode_state.
// A pin change is applied only when no transaction stays live, the pending flag
// mirrors the accepted and applied words, and the mode encoding stays legal.
module dcm_mode_state_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        dev_reset,
    input logic        mr0_write_legal,
    input logic        mode_write_illegal,
    input logic [ 2:0] cmd_mode_bl,
    input logic [ 3:0] cmd_mode_rl,
    input logic [ 3:0] cmd_mode_wl,
    input logic        any_live_next,
    input logic [ 1:0] mode_res,
    input logic [ 2:0] mode_bl,
    input logic [ 3:0] mode_rl,
    input logic [ 3:0] mode_wl,
    input logic        cfg_change_pending,
    input logic        sync_stale_reg,
    input logic [11:0] cfg_word,
    input logic [11:0] cfg_prev_reg,
    input logic [11:0] cfg_accepted_reg,
    input logic [11:0] cfg_applied_reg
);

  `include "dcm_defs.vh"

  // Word layout {valid, burst code, read latency, write latency}.
  localparam int CFG_WL_LSB = 0;
  localparam int CFG_RL_LSB = CFG_WL_LSB + LAT_W;
  localparam int CFG_BL_LSB = CFG_RL_LSB + LAT_W;
  localparam int CFG_VALID_BIT = CFG_BL_LSB + BL_W;
  localparam logic [1:0] RES_ILLEGAL = 2'd3;

  localparam logic [11:0] CFG_INVALID = 12'd0;

  // Checker-only flop, known from the start so that nothing is judged before
  // the first reset edge (every control flop of the unit is reset at it); it
  // is never synthesized.
  /* verilator lint_off PROCASSINIT */
  logic armed_reg = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    if (!rst_n) armed_reg <= 1'b1;
  end

  logic accepted_valid;
  logic cfg_request;
  logic rule_cfg_path;
  logic mode_fields_zero;

  assign accepted_valid = cfg_accepted_reg[CFG_VALID_BIT];
  assign cfg_request = (cfg_accepted_reg != cfg_applied_reg);
  // An edge at which neither reset nor a legal register-0 write takes
  // precedence, so only the configuration path and illegal writes act.
  assign rule_cfg_path = rst_n && !dev_reset && !mr0_write_legal;
  assign mode_fields_zero = (mode_bl == BL_NONE) && (mode_rl == 4'd0) && (mode_wl == 4'd0);

  property p_res_encoding;
    @(posedge clk) disable iff (!armed_reg) mode_res != RES_ILLEGAL;
  endproperty
  a_res_encoding :
  assert property (p_res_encoding)
  else $error("mode_res holds the unused encoding 3");

  property p_unknown_fields_zero;
    @(posedge clk) disable iff (!armed_reg) (mode_res == RES_UNKNOWN) |-> mode_fields_zero;
  endproperty
  a_unknown_fields_zero :
  assert property (p_unknown_fields_zero)
  else $error("mode fields not 0 while mode_res is UNKNOWN");

  property p_pending_mirrors_words;
    @(posedge clk) disable iff (!armed_reg) cfg_change_pending == cfg_request;
  endproperty
  a_pending_mirrors_words :
  assert property (p_pending_mirrors_words)
  else $error("cfg_change_pending differs from (accepted != applied)");

  // What the decoder and the bank tracker guarantee together: a legal
  // register-0 write never carries a reserved field value.
  property p_mr0_fields_legal;
    @(posedge clk) disable iff (!armed_reg) mr0_write_legal |-> (cmd_mode_bl inside {[BL_MIN : BL_MAX]})
      && (cmd_mode_rl >= RL_MIN) && (cmd_mode_wl >= WL_MIN);
  endproperty
  a_mr0_fields_legal :
  assert property (p_mr0_fields_legal)
  else $error("a legal register-0 write carries a reserved field");

  // The queue sizes windows from the mode in force with no guard of its own.
  property p_mode_fields_legal;
    @(posedge clk) disable iff (!armed_reg) (mode_res != RES_UNKNOWN) |-> (mode_res == RES_KNOWN
      || mode_res == RES_CONFIG) && (mode_bl inside {[BL_MIN : BL_MAX]}) && (mode_rl >= RL_MIN)
      && (mode_wl >= WL_MIN);
  endproperty
  a_mode_fields_legal :
  assert property (p_mode_fields_legal)
  else $error("mode in force with a reserved field");

  property p_outputs_known;
    @(posedge clk) disable iff (!armed_reg) !$isunknown(
        {mode_res, mode_bl, mode_rl, mode_wl, cfg_change_pending}
    );
  endproperty
  a_outputs_known :
  assert property (p_outputs_known)
  else $error("X on a mode output after reset");

  property p_word_normalised;
    @(posedge clk) disable iff (!armed_reg)
      (cfg_word == '0) || (cfg_word[CFG_VALID_BIT]
       && (cfg_word[CFG_BL_LSB+:BL_W] >= BL_MIN) && (cfg_word[CFG_BL_LSB+:BL_W] <= BL_MAX)
       && (cfg_word[CFG_RL_LSB+:LAT_W] >= RL_MIN) && (cfg_word[CFG_WL_LSB+:LAT_W] >= WL_MIN));
  endproperty
  a_word_normalised :
  assert property (p_word_normalised)
  else $error("normalised configuration word is neither valid nor all zeros");

  // The sample that was in the synchronizer before the reset edge never
  // reaches the filter.
  property p_stale_masked;
    @(posedge clk) disable iff (!armed_reg) sync_stale_reg |-> (cfg_word == CFG_INVALID);
  endproperty
  a_stale_masked :
  assert property (p_stale_masked)
  else $error("the first cycle after reset passed a synchronizer sample to the filter");

  property p_filter_takes_stable;
    @(posedge clk) disable iff (!armed_reg)
      (rst_n && (cfg_word == cfg_prev_reg)) |=> (cfg_accepted_reg == $past(
        cfg_word
    ));
  endproperty
  a_filter_takes_stable :
  assert property (p_filter_takes_stable)
  else $error("a word stable for two cycles was not accepted");

  property p_filter_holds_changing;
    @(posedge clk) disable iff (!armed_reg) (rst_n && (cfg_word != cfg_prev_reg)) |=> $stable(
        cfg_accepted_reg
    );
  endproperty
  a_filter_holds_changing :
  assert property (p_filter_holds_changing)
  else $error("accepted word changed while the synchronized word was not stable");

  // Monitor reset: nothing of the pins survives it, so the mode after reset
  // never depends on power-up values; the pins are taken afterwards.
  property p_reset_unknown;
    @(posedge clk) disable iff (!armed_reg) !rst_n |=> (mode_res == RES_UNKNOWN) && mode_fields_zero
      && !cfg_change_pending && sync_stale_reg && (cfg_prev_reg == CFG_INVALID)
      && (cfg_accepted_reg == CFG_INVALID) && (cfg_applied_reg == CFG_INVALID);
  endproperty
  a_reset_unknown :
  assert property (p_reset_unknown)
  else $error("monitor reset did not leave the mode UNKNOWN with the filter at the invalid word");

  property p_stale_one_cycle;
    @(posedge clk) disable iff (!armed_reg) rst_n |=> !sync_stale_reg;
  endproperty
  a_stale_one_cycle :
  assert property (p_stale_one_cycle)
  else $error("the synchronizer sample was masked beyond the first cycle after reset");

  property p_dev_reset_takes_config;
    @(posedge clk) disable iff (!armed_reg) (rst_n && dev_reset) |=> (cfg_applied_reg == $past(
        cfg_accepted_reg
    )) && (mode_res == ($past(
        accepted_valid
    ) ? RES_CONFIG : RES_UNKNOWN)) && (!$past(
        accepted_valid
    ) || ({mode_bl, mode_rl, mode_wl} == $past(
        cfg_accepted_reg[CFG_VALID_BIT-1:0]
    )));
  endproperty
  a_dev_reset_takes_config :
  assert property (p_dev_reset_takes_config)
  else $error("device reset did not take the mode from the accepted word");

  property p_mr0_write_known;
    @(posedge clk) disable iff (!armed_reg)
      (rst_n && !dev_reset && mr0_write_legal) |=> (mode_res == RES_KNOWN)
      && (mode_bl == $past(
        cmd_mode_bl
    )) && (mode_rl == $past(
        cmd_mode_rl
    )) && (mode_wl == $past(
        cmd_mode_wl
    )) && (cfg_applied_reg == $past(
        cfg_accepted_reg
    ));
  endproperty
  a_mr0_write_known :
  assert property (p_mr0_write_known)
  else $error("a legal register-0 write did not give a KNOWN mode with its fields");

  // The safe mode change: while a transaction stays live (or nothing is
  // pending) the configuration path leaves the mode and the applied word alone.
  property p_cfg_held_while_live;
    @(posedge clk) disable iff (!armed_reg)
      (rule_cfg_path && !mode_write_illegal && (any_live_next || !cfg_request)) |=>
      $stable(
        cfg_applied_reg
    ) && $stable(
        mode_res
    ) && $stable(
        mode_bl
    ) && $stable(
        mode_rl
    ) && $stable(
        mode_wl
    );
  endproperty
  a_cfg_held_while_live :
  assert property (p_cfg_held_while_live)
  else $error("mode changed by the configuration path while a transaction is live");

  property p_illegal_write_unknown;
    @(posedge clk) disable iff (!armed_reg)
      (rule_cfg_path && mode_write_illegal && (any_live_next || !cfg_request || !accepted_valid))
      |=> (mode_res == RES_UNKNOWN) && (any_live_next ? $stable(
        cfg_applied_reg
    ) : 1'b1);
  endproperty
  a_illegal_write_unknown :
  assert property (p_illegal_write_unknown)
  else $error("an illegal mode write did not leave the mode UNKNOWN");

  property p_cfg_apply_valid;
    @(posedge clk) disable iff (!armed_reg)
      (rule_cfg_path && cfg_request && !any_live_next && accepted_valid) |=>
      (cfg_applied_reg == $past(
        cfg_accepted_reg
    )) && (mode_res == RES_CONFIG) && ({mode_bl, mode_rl, mode_wl} == $past(
        cfg_accepted_reg[CFG_VALID_BIT-1:0]
    ));
  endproperty
  a_cfg_apply_valid :
  assert property (p_cfg_apply_valid)
  else $error("a pending valid word was not applied once the queue was idle");

  property p_cfg_apply_invalid_revokes;
    @(posedge clk) disable iff (!armed_reg)
      (rule_cfg_path && cfg_request && !any_live_next && !accepted_valid
       && (mode_res == RES_CONFIG)) |=>
      (cfg_applied_reg == $past(
        cfg_accepted_reg
    )) && (mode_res == RES_UNKNOWN);
  endproperty
  a_cfg_apply_invalid_revokes :
  assert property (p_cfg_apply_invalid_revokes)
  else $error("withdrawn configuration pins left a CONFIG mode in force");

  property p_cfg_apply_invalid_keeps;
    @(posedge clk) disable iff (!armed_reg)
      (rule_cfg_path && !mode_write_illegal && cfg_request && !any_live_next
       && !accepted_valid && (mode_res != RES_CONFIG)) |=>
      (cfg_applied_reg == $past(
        cfg_accepted_reg
    )) && $stable(
        mode_res
    ) && $stable(
        mode_bl
    ) && $stable(
        mode_rl
    ) && $stable(
        mode_wl
    );
  endproperty
  a_cfg_apply_invalid_keeps :
  assert property (p_cfg_apply_invalid_keeps)
  else $error("withdrawn configuration pins changed a KNOWN or UNKNOWN mode");

  // Reach: the safe-change paths are exercised, not only implied.
  c_request_waits :
  cover property (@(posedge clk) disable iff (!armed_reg) rule_cfg_path && cfg_request && any_live_next);
  c_request_applied :
  cover property (@(posedge clk) disable iff (!armed_reg) rule_cfg_path && cfg_request && !any_live_next);
  c_request_discarded :
  cover property (@(posedge clk) disable iff (!armed_reg) rst_n && !dev_reset && mr0_write_legal && cfg_request);

endmodule

bind dcm_mode_state dcm_mode_state_checker u_dcm_mode_state_checker (.*);
