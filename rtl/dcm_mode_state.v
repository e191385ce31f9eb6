// dcm_mode_state: burst length and latencies with their resolution, from an
// observed mode write or the synchronized, stability-filtered configuration
// pins; a pin change waits as a pending request until no transaction is live.
module dcm_mode_state (
    input  wire       clk,
    input  wire       rst_n,
    input  wire       dev_reset,
    input  wire       cfg_valid,
    input  wire [2:0] cfg_burst_len,
    input  wire [3:0] cfg_read_lat,
    input  wire [3:0] cfg_write_lat,
    input  wire       mr0_write_legal,
    input  wire       mode_write_illegal,
    input  wire [2:0] cmd_mode_bl,
    input  wire [3:0] cmd_mode_rl,
    input  wire [3:0] cmd_mode_wl,
    input  wire       any_live_next,
    output wire [1:0] mode_res,
    output wire [2:0] mode_bl,
    output wire [3:0] mode_rl,
    output wire [3:0] mode_wl,
    output wire       cfg_change_pending
);

  `include "dcm_defs.vh"

  // Configuration word {valid, burst code, read latency, write latency}.
  localparam CFG_W = 1 + BL_W + LAT_W + LAT_W;
  localparam CFG_WL_LSB = 0;
  localparam CFG_RL_LSB = CFG_WL_LSB + LAT_W;
  localparam CFG_BL_LSB = CFG_RL_LSB + LAT_W;
  localparam CFG_VALID_BIT = CFG_BL_LSB + BL_W;
  // The normalised invalid word: what the filter and the applied word reset to.
  localparam [CFG_W-1:0] CFG_INVALID = {CFG_W{1'b0}};

  wire [CFG_W-1:0] cfg_async;
  wire [CFG_W-1:0] cfg_sync;
  wire [ BL_W-1:0] sync_bl;
  wire [LAT_W-1:0] sync_rl;
  wire [LAT_W-1:0] sync_wl;
  wire             sync_legal;
  wire [CFG_W-1:0] cfg_word;
  wire [CFG_W-1:0] cfg_accepted_next;
  wire             cfg_request;
  wire             accepted_valid;

  // Mode that the accepted word gives: CONFIG if valid, else UNKNOWN.
  wire [RES_W-1:0] cfg_mode_res;
  wire [ BL_W-1:0] cfg_mode_bl;
  wire [LAT_W-1:0] cfg_mode_rl;
  wire [LAT_W-1:0] cfg_mode_wl;

  // Control state. The stability filter is reset, unlike the synchronizer in
  // front of it, so the mode after reset never depends on power-up values.
  reg              sync_stale_reg;
  reg  [CFG_W-1:0] cfg_prev_reg;
  reg  [CFG_W-1:0] cfg_accepted_reg;
  reg  [CFG_W-1:0] cfg_applied_reg;
  reg  [CFG_W-1:0] cfg_applied_next;
  reg  [RES_W-1:0] mode_res_reg;
  reg  [RES_W-1:0] mode_res_next;
  reg  [ BL_W-1:0] mode_bl_reg;
  reg  [ BL_W-1:0] mode_bl_next;
  reg  [LAT_W-1:0] mode_rl_reg;
  reg  [LAT_W-1:0] mode_rl_next;
  reg  [LAT_W-1:0] mode_wl_reg;
  reg  [LAT_W-1:0] mode_wl_next;
  reg              cfg_pending_reg;
  wire             cfg_pending_next;

  assign cfg_async = {cfg_valid, cfg_burst_len, cfg_read_lat, cfg_write_lat};

  // Each bit crosses through the project's synchronizer wrapper.
  dcm_sync_2ff #(
      .WIDTH(CFG_W)
  ) u_cfg_sync (
      .clk     (clk),
      .async_in(cfg_async),
      .sync_out(cfg_sync)
  );

  // Normalise: a word with a reserved field counts as cfg_valid low, and every
  // invalid word is all zeros, so that two invalid words never differ. In the
  // first cycle after a monitor reset the synchronizer still holds a sample
  // from before the reset edge (a power-up value if the clock had not run), so
  // the filter sees the invalid word instead.
  assign sync_bl = cfg_sync[CFG_BL_LSB+:BL_W];
  assign sync_rl = cfg_sync[CFG_RL_LSB+:LAT_W];
  assign sync_wl = cfg_sync[CFG_WL_LSB+:LAT_W];
  assign sync_legal = cfg_sync[CFG_VALID_BIT]
                      && (sync_bl >= BL_MIN)
                      && (sync_bl <= BL_MAX)
                      && (sync_rl >= RL_MIN)
                      && (sync_wl >= WL_MIN);
  assign cfg_word = (sync_legal && !sync_stale_reg) ? cfg_sync : CFG_INVALID;

  // A word is accepted only after two identical synchronized samples, so a
  // multi-bit change caught mid-skew is never taken.
  assign cfg_accepted_next = (cfg_word == cfg_prev_reg) ? cfg_word : cfg_accepted_reg;

  // The request is judged on the registered words, so a word accepted at this
  // edge is acted on from the next cycle.
  assign cfg_request = (cfg_accepted_reg != cfg_applied_reg);
  assign accepted_valid = cfg_accepted_reg[CFG_VALID_BIT];
  assign cfg_mode_res = accepted_valid ? RES_CONFIG : RES_UNKNOWN;
  assign cfg_mode_bl = accepted_valid ? cfg_accepted_reg[CFG_BL_LSB+:BL_W] : BL_NONE;
  assign cfg_mode_rl = accepted_valid ? cfg_accepted_reg[CFG_RL_LSB+:LAT_W] : {LAT_W{1'b0}};
  assign cfg_mode_wl = accepted_valid ? cfg_accepted_reg[CFG_WL_LSB+:LAT_W] : {LAT_W{1'b0}};

  // First rule that applies: device reset, a legal register-0 write, then an
  // illegal mode write followed by a pending request once nothing is live.
  always @* begin
    cfg_applied_next = cfg_applied_reg;
    mode_res_next    = mode_res_reg;
    mode_bl_next     = mode_bl_reg;
    mode_rl_next     = mode_rl_reg;
    mode_wl_next     = mode_wl_reg;
    if (dev_reset) begin
      cfg_applied_next = cfg_accepted_reg;
      mode_res_next    = cfg_mode_res;
      mode_bl_next     = cfg_mode_bl;
      mode_rl_next     = cfg_mode_rl;
      mode_wl_next     = cfg_mode_wl;
    end else if (mr0_write_legal) begin
      // The latest observed event wins: a pending pin change is discarded.
      cfg_applied_next = cfg_accepted_reg;
      mode_res_next    = RES_KNOWN;
      mode_bl_next     = cmd_mode_bl;
      mode_rl_next     = cmd_mode_rl;
      mode_wl_next     = cmd_mode_wl;
    end else begin
      if (mode_write_illegal) begin
        mode_res_next = RES_UNKNOWN;
        mode_bl_next  = BL_NONE;
        mode_rl_next  = {LAT_W{1'b0}};
        mode_wl_next  = {LAT_W{1'b0}};
      end
      // Applied only when no slot stays live, so no transaction in flight is
      // framed with one mode and completed under another.
      if (cfg_request && !any_live_next) begin
        cfg_applied_next = cfg_accepted_reg;
        if (accepted_valid) begin
          mode_res_next = RES_CONFIG;
          mode_bl_next  = cfg_mode_bl;
          mode_rl_next  = cfg_mode_rl;
          mode_wl_next  = cfg_mode_wl;
        end else if (!mode_write_illegal && (mode_res_reg == RES_CONFIG)) begin
          // Withdrawn pins revoke only what they gave; a KNOWN mode stays.
          mode_res_next = RES_UNKNOWN;
          mode_bl_next  = BL_NONE;
          mode_rl_next  = {LAT_W{1'b0}};
          mode_wl_next  = {LAT_W{1'b0}};
        end
      end
    end
  end

  assign cfg_pending_next = (cfg_accepted_next != cfg_applied_next);

  // After reset the mode is UNKNOWN until the filter accepts a word, which is
  // then applied by the rules above like any other pin change.
  always @(posedge clk) begin
    if (!rst_n) begin
      sync_stale_reg   <= 1'b1;
      cfg_prev_reg     <= CFG_INVALID;
      cfg_accepted_reg <= CFG_INVALID;
      cfg_applied_reg  <= CFG_INVALID;
      mode_res_reg     <= RES_UNKNOWN;
      mode_bl_reg      <= BL_NONE;
      mode_rl_reg      <= {LAT_W{1'b0}};
      mode_wl_reg      <= {LAT_W{1'b0}};
      cfg_pending_reg  <= 1'b0;
    end else begin
      sync_stale_reg   <= 1'b0;
      cfg_prev_reg     <= cfg_word;
      cfg_accepted_reg <= cfg_accepted_next;
      cfg_applied_reg  <= cfg_applied_next;
      mode_res_reg     <= mode_res_next;
      mode_bl_reg      <= mode_bl_next;
      mode_rl_reg      <= mode_rl_next;
      mode_wl_reg      <= mode_wl_next;
      cfg_pending_reg  <= cfg_pending_next;
    end
  end

  assign mode_res = mode_res_reg;
  assign mode_bl = mode_bl_reg;
  assign mode_rl = mode_rl_reg;
  assign mode_wl = mode_wl_reg;
  assign cfg_change_pending = cfg_pending_reg;

endmodule
