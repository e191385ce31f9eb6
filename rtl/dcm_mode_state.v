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

endmodule
