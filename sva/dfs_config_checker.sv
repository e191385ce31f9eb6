// dfs_config_checker: bound assertions on the configuration unit. Registers load
// only on an apply; judging flags change only at a check edge; an active stream
// has a legal burst code and whole bursts in a non-empty region inside the
// address space, and active regions never overlap; active and refused streams
// partition the enabled ones.
module dfs_config_checker #(
    parameter STREAMS = 4,
    parameter ADDR_W  = 30
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          cfg_apply,
    input logic                          cfg_map,
    input logic [           STREAMS-1:0] cfg_enable,
    input logic [           STREAMS-1:0] cfg_dir,
    input logic [    STREAMS*ADDR_W-1:0] cfg_base,
    input logic [    STREAMS*ADDR_W-1:0] cfg_frame_len,
    input logic [         STREAMS*3-1:0] cfg_burst_len,
    input logic                          map,
    input logic [           STREAMS-1:0] stream_enable,
    input logic [           STREAMS-1:0] stream_dir,
    input logic [    STREAMS*ADDR_W-1:0] stream_base_flat,
    input logic [STREAMS*(ADDR_W+1)-1:0] stream_end_flat,
    input logic [         STREAMS*3-1:0] stream_burst_flat,
    input logic                          check_now,
    input logic [           STREAMS-1:0] active,
    input logic [           STREAMS-1:0] cfg_err,
    input logic                          applied,
    input logic                          config_evt,
    input logic [                   2:0] config_stream,
    input logic [            ADDR_W-1:0] config_base
);

  localparam END_W = ADDR_W + 1;
  localparam CFG_W = 1 + 2 * STREAMS + STREAMS * (ADDR_W + END_W + 3);

  wire [CFG_W-1:0] cfg_regs = {
    map, stream_enable, stream_dir, stream_base_flat, stream_end_flat, stream_burst_flat
  };
  wire [STREAMS*END_W-1:0] pin_end;

  // active_overlap[s*STREAMS+t]: two distinct active streams share an address.
  logic [STREAMS*STREAMS-1:0] active_overlap;
  logic [STREAMS-1:0] end_wrong;
  logic [STREAMS-1:0] burst_wrong;
  genvar stream;
  genvar other;
  generate
    for (stream = 0; stream < STREAMS; stream = stream + 1) begin : g_row
      assign pin_end[stream*END_W+:END_W] = {1'b0, cfg_base[stream*ADDR_W+:ADDR_W]}
          + {1'b0, cfg_frame_len[stream*ADDR_W+:ADDR_W]};
      for (other = 0; other < STREAMS; other = other + 1) begin : g_col
        if (other == stream) begin : g_self
          assign active_overlap[stream*STREAMS+other] = 1'b0;
        end else begin : g_pair
          assign active_overlap[stream*STREAMS+other] = active[stream] && active[other]
              && ({1'b0, stream_base_flat[stream*ADDR_W+:ADDR_W]}
                  < stream_end_flat[other*END_W+:END_W])
              && ({1'b0, stream_base_flat[other*ADDR_W+:ADDR_W]}
                  < stream_end_flat[stream*END_W+:END_W]);
        end
      end
      // An active region is non-empty and inside the address space.
      assign end_wrong[stream] = active[stream]
          && ((stream_end_flat[stream*END_W+:END_W] <= {1'b0, stream_base_flat[stream*ADDR_W+:ADDR_W]})
              || (stream_end_flat[stream*END_W+:END_W] > {1'b1, {ADDR_W{1'b0}}}));
      // C1 and C3 on the registered setting: a code of 1 to 4, and a length
      // (end - base) that holds whole bursts of 2**code beats.
      wire [2:0] code = stream_burst_flat[stream*3+:3];
      wire [END_W-1:0] frame_len = stream_end_flat[stream*END_W+:END_W]
          - {1'b0, stream_base_flat[stream*ADDR_W+:ADDR_W]};
      wire code_legal = (code >= 3'd1) && (code <= 3'd4);
      wire len_whole = code_legal && ((frame_len % (END_W'(1) << code)) == '0);
      assign burst_wrong[stream] = active[stream] && !(code_legal && len_whole);
    end
  endgenerate

  logic                      past_rst_n;
  logic                      past_apply;
  logic                      past_check_now;
  logic                      past_config_evt;
  logic [         CFG_W-1:0] past_cfg_regs;
  logic [       STREAMS-1:0] past_active;
  logic [       STREAMS-1:0] past_cfg_err;
  logic                      past_applied;
  logic                      past_map_pin;
  logic [       STREAMS-1:0] past_enable_pin;
  logic [       STREAMS-1:0] past_dir_pin;
  logic [STREAMS*ADDR_W-1:0] past_base_pin;
  logic [ STREAMS*END_W-1:0] past_end_pin;
  logic [     STREAMS*3-1:0] past_burst_pin;

  always_ff @(posedge clk) begin
    past_rst_n      <= rst_n;
    past_apply      <= cfg_apply;
    past_check_now  <= check_now;
    past_config_evt <= config_evt;
    past_cfg_regs   <= cfg_regs;
    past_active     <= active;
    past_cfg_err    <= cfg_err;
    past_applied    <= applied;
    past_map_pin    <= cfg_map;
    past_enable_pin <= cfg_enable;
    past_dir_pin    <= cfg_dir;
    past_base_pin   <= cfg_base;
    past_end_pin    <= pin_end;
    past_burst_pin  <= cfg_burst_len;
  end

  wire held_run = past_rst_n;

  a_check_follows_apply :
  assert property (@(posedge clk) disable iff (!rst_n) held_run |-> check_now == past_apply)
  else $error("dfs_config: check_now %b after apply %b", check_now, past_apply);

  a_regs_load_on_apply :
  assert property (@(posedge clk) disable iff (!rst_n)
      held_run && past_apply |-> cfg_regs == {
        past_map_pin, past_enable_pin, past_dir_pin, past_base_pin, past_end_pin, past_burst_pin
      })
  else $error("dfs_config: registers differ from the applied pins");

  a_regs_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      held_run && !past_apply |-> cfg_regs == past_cfg_regs)
  else $error("dfs_config: configuration registers changed without an apply");

  a_flags_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      held_run && !past_check_now
      |-> (active == past_active) && (cfg_err == past_cfg_err) && (applied == past_applied))
  else $error("dfs_config: judging flags changed outside a check edge");

  a_applied_after_check :
  assert property (@(posedge clk) disable iff (!rst_n) held_run && past_check_now |-> applied)
  else $error("dfs_config: applied low after a check");

  a_event_matches_refusal :
  assert property (@(posedge clk) disable iff (!rst_n)
      held_run && past_check_now |-> past_config_evt == (cfg_err != '0))
  else $error("dfs_config: CONFIG event %b, refused streams %b", past_config_evt, cfg_err);

  a_event_in_check :
  assert property (@(posedge clk) disable iff (!rst_n) config_evt |-> check_now)
  else $error("dfs_config: CONFIG event outside a check cycle");

  a_event_fields_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      !config_evt |-> (config_stream == '0) && (config_base == '0))
  else $error("dfs_config: config_stream or config_base non-zero without an event");

  a_active_or_refused :
  assert property (@(posedge clk) disable iff (!rst_n) (active & cfg_err) == '0)
  else $error("dfs_config: a stream both active and refused: %b %b", active, cfg_err);

  a_partition_enabled :
  assert property (@(posedge clk) disable iff (!rst_n)
      !check_now |-> (active | cfg_err) == stream_enable)
  else
    $error(
        "dfs_config: active %b and refused %b do not partition enabled %b",
        active,
        cfg_err,
        stream_enable
    );

  a_active_no_overlap :
  assert property (@(posedge clk) disable iff (!rst_n) !check_now |-> active_overlap == '0)
  else $error("dfs_config: two active regions overlap");

  a_active_region_sane :
  assert property (@(posedge clk) disable iff (!rst_n) !check_now |-> end_wrong == '0)
  else $error("dfs_config: an active region is empty or runs past the address space");

  a_active_burst_legal :
  assert property (@(posedge clk) disable iff (!rst_n) !check_now |-> burst_wrong == '0)
  else
    $error(
        "dfs_config: active streams %b with an illegal burst code or a length of part bursts",
        burst_wrong
    );

  a_nothing_before_apply :
  assert property (@(posedge clk) disable iff (!rst_n) !applied |-> (active == '0) && (cfg_err == '0))
  else $error("dfs_config: judging before the first check");

  c_refused :
  cover property (@(posedge clk) disable iff (!rst_n) config_evt);
  c_accepted :
  cover property (@(posedge clk) disable iff (!rst_n) check_now && !config_evt);
  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) check_now && cfg_apply);

  // Meaningful in a four-state simulator or on a netlist.
  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) held_run |-> !$isunknown(
      {cfg_regs, check_now, active, cfg_err, applied, config_evt, config_stream, config_base}
  ))
  else $error("dfs_config: unknown value on an output after reset");

endmodule

bind dfs_config dfs_config_checker #(
    .STREAMS(STREAMS),
    .ADDR_W (ADDR_W)
) u_dfs_config_checker (.*);
