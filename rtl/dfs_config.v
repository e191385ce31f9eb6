// dfs_config: stream configuration registers taken on cfg_apply, each stream's
// own checks at load, the overlap check in the following cycle, and the active,
// refused and applied flags that gate judging from the check edge on.
module dfs_config #(
    parameter STREAMS = 4,
    parameter ADDR_W  = 30
) (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire                          cfg_apply,
    input  wire                          cfg_map,
    input  wire [           STREAMS-1:0] cfg_enable,
    input  wire [           STREAMS-1:0] cfg_dir,
    input  wire [    STREAMS*ADDR_W-1:0] cfg_base,
    input  wire [    STREAMS*ADDR_W-1:0] cfg_frame_len,
    input  wire [         STREAMS*3-1:0] cfg_burst_len,
    output wire                          map,
    output wire [           STREAMS-1:0] stream_enable,
    output wire [           STREAMS-1:0] stream_dir,
    output wire [    STREAMS*ADDR_W-1:0] stream_base_flat,
    output wire [STREAMS*(ADDR_W+1)-1:0] stream_end_flat,
    output wire [         STREAMS*3-1:0] stream_burst_flat,
    output wire                          check_now,
    output wire [           STREAMS-1:0] active,
    output wire [           STREAMS-1:0] cfg_err,
    output wire                          applied,
    output wire                          config_evt,
    output wire [                   2:0] config_stream,
    output wire [            ADDR_W-1:0] config_base
);

  `include "dfs_defs.vh"

  localparam END_W = ADDR_W + 1;

  reg                        map_reg;
  reg  [        STREAMS-1:0] enable_reg;
  reg  [        STREAMS-1:0] dir_reg;
  reg  [ STREAMS*ADDR_W-1:0] base_reg;
  reg  [  STREAMS*END_W-1:0] end_reg;
  reg  [   STREAMS*BL_W-1:0] burst_reg;
  // Own checks C1 to C4 and a non-empty region, judged on the pins at load.
  reg  [        STREAMS-1:0] own_fail_reg;
  // With a single stream there is no pair to compare and this is unused.
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [        STREAMS-1:0] nonempty_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg                        check_now_reg;
  reg  [        STREAMS-1:0] active_reg;
  reg  [        STREAMS-1:0] cfg_err_reg;
  reg                        applied_reg;

  wire [  STREAMS*END_W-1:0] pin_end;
  wire [        STREAMS-1:0] pin_own_fail;
  wire [        STREAMS-1:0] pin_nonempty;
  // overlap_pair[s*STREAMS+t]: streams s and t (s != t) share an address.
  wire [STREAMS*STREAMS-1:0] overlap_pair;
  wire [        STREAMS-1:0] overlap;
  wire [        STREAMS-1:0] fail;
  reg  [   STREAM_IDX_W-1:0] lowest_fail;
  reg  [         ADDR_W-1:0] lowest_base;

  genvar stream;
  genvar other;
  generate
    for (stream = 0; stream < STREAMS; stream = stream + 1) begin : g_own
      wire [ADDR_W-1:0] base_pin = cfg_base[stream*ADDR_W+:ADDR_W];
      wire [ADDR_W-1:0] len_pin = cfg_frame_len[stream*ADDR_W+:ADDR_W];
      wire [BL_W-1:0] code_pin = cfg_burst_len[stream*BL_W+:BL_W];
      wire [END_W-1:0] end_pin = {1'b0, base_pin} + {1'b0, len_pin};
      wire code_bad = (code_pin < BL_MIN) || (code_pin > BL_MAX);
      wire len_zero = (len_pin == {ADDR_W{1'b0}});
      // A frame must hold whole bursts: a code's burst is 2**code beats, so
      // the length's low code bits are zero.
      wire [BEAT_BITS-1:0] burst_mask = ~({BEAT_BITS{1'b1}} << code_pin);
      wire len_ragged = !code_bad && ((len_pin[BEAT_BITS-1:0] & burst_mask) != {BEAT_BITS{1'b0}});
      // end may equal 2**ADDR_W (region up to the top), never exceed it.
      wire end_over = end_pin[ADDR_W] && (end_pin[ADDR_W-1:0] != {ADDR_W{1'b0}});
      assign pin_end[stream*END_W+:END_W] = end_pin;
      assign pin_own_fail[stream] = code_bad || len_zero || len_ragged || end_over;
      assign pin_nonempty[stream] = !len_zero;
    end

    // Overlap on the registered regions, in the check cycle; the direction
    // does not matter, since one buffer region belongs to one stream.
    for (stream = 0; stream < STREAMS; stream = stream + 1) begin : g_row
      for (other = 0; other < STREAMS; other = other + 1) begin : g_col
        if (other == stream) begin : g_self
          assign overlap_pair[stream*STREAMS+other] = 1'b0;
        end else begin : g_pair
          assign overlap_pair[stream*STREAMS+other] =
              enable_reg[stream] && enable_reg[other]
              && nonempty_reg[stream] && nonempty_reg[other]
              && ({1'b0, base_reg[stream*ADDR_W+:ADDR_W]} < end_reg[other*END_W+:END_W])
              && ({1'b0, base_reg[other*ADDR_W+:ADDR_W]} < end_reg[stream*END_W+:END_W]);
        end
      end
      assign overlap[stream] = |overlap_pair[stream*STREAMS+:STREAMS];
      assign fail[stream] = enable_reg[stream] && (own_fail_reg[stream] || overlap[stream]);
    end
  endgenerate

  integer index;
  always @* begin
    lowest_fail = {STREAM_IDX_W{1'b0}};
    lowest_base = {ADDR_W{1'b0}};
    for (index = STREAMS - 1; index >= 0; index = index - 1) begin
      if (check_now_reg && fail[index]) begin
        lowest_fail = index[STREAM_IDX_W-1:0];
        lowest_base = base_reg[index*ADDR_W+:ADDR_W];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      map_reg       <= MAP_ROW_BANK_COL;
      enable_reg    <= {STREAMS{1'b0}};
      dir_reg       <= {STREAMS{1'b0}};
      base_reg      <= {(STREAMS * ADDR_W) {1'b0}};
      end_reg       <= {(STREAMS * END_W) {1'b0}};
      burst_reg     <= {(STREAMS * BL_W) {1'b0}};
      own_fail_reg  <= {STREAMS{1'b0}};
      nonempty_reg  <= {STREAMS{1'b0}};
      check_now_reg <= 1'b0;
    end else begin
      check_now_reg <= cfg_apply;
      if (cfg_apply) begin
        map_reg      <= cfg_map;
        enable_reg   <= cfg_enable;
        dir_reg      <= cfg_dir;
        base_reg     <= cfg_base;
        end_reg      <= pin_end;
        burst_reg    <= cfg_burst_len;
        own_fail_reg <= pin_own_fail;
        nonempty_reg <= pin_nonempty;
      end
    end
  end

  // Judging restarts at the check edge, so the transfer in S2 during the check
  // cycle is still judged under the previous flags.
  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg  <= {STREAMS{1'b0}};
      cfg_err_reg <= {STREAMS{1'b0}};
      applied_reg <= 1'b0;
    end else if (check_now_reg) begin
      active_reg  <= enable_reg & ~fail;
      cfg_err_reg <= fail;
      applied_reg <= 1'b1;
    end
  end

  assign map               = map_reg;
  assign stream_enable     = enable_reg;
  assign stream_dir        = dir_reg;
  assign stream_base_flat  = base_reg;
  assign stream_end_flat   = end_reg;
  assign stream_burst_flat = burst_reg;
  assign check_now         = check_now_reg;
  assign active            = active_reg;
  assign cfg_err           = cfg_err_reg;
  assign applied           = applied_reg;
  assign config_evt        = check_now_reg && (|fail);
  assign config_stream     = lowest_fail;
  assign config_base       = lowest_base;

endmodule
