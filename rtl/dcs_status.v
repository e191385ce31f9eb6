// dcs_status: the cycle time stamp and, per error class, a pulse, a sticky
// flag and a saturating counter; the command counter, the first-error capture
// and per rule the smallest spacing seen. clear_sticky clears all but the stamp.
module dcs_status #(
    parameter BA_W  = 4,
    parameter FIG_W = 8,
    parameter TS_W  = 16,
    parameter CNT_W = 16
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire                clear_sticky,
    input  wire                s2_cmd,
    input  wire [    BA_W-1:0] s2_bank,
    input  wire [    TS_W-1:0] s2_ts,
    input  wire [        14:0] s2_observed,
    input  wire [        14:0] s2_broken,
    input  wire [15*FIG_W-1:0] s2_spacing_flat,
    input  wire [   FIG_W-1:0] s2_low_spacing,
    input  wire                overflow_evt,
    output wire [    TS_W-1:0] ts_now,
    output wire [        15:0] err_pulse,
    output wire [        15:0] err_sticky,
    output wire [16*CNT_W-1:0] err_count,
    output wire [   CNT_W-1:0] cmd_count,
    output wire                first_err_valid,
    output wire [         3:0] first_err_class,
    output wire [    BA_W-1:0] first_err_bank,
    output wire [   FIG_W-1:0] first_err_spacing,
    output wire [    TS_W-1:0] first_err_ts,
    output wire [15*FIG_W-1:0] min_spacing
);

  `include "dcs_defs.vh"

  localparam [CNT_W-1:0] CNT_ZERO = {CNT_W{1'b0}};
  localparam [CNT_W-1:0] CNT_ONE = {{(CNT_W - 1) {1'b0}}, 1'b1};
  localparam [CNT_W-1:0] CNT_MAX = {CNT_W{1'b1}};
  localparam [TS_W-1:0] TS_ZERO = {TS_W{1'b0}};
  localparam [TS_W-1:0] TS_ONE = {{(TS_W - 1) {1'b0}}, 1'b1};
  localparam [FIG_W-1:0] FIG_ZERO = {FIG_W{1'b0}};
  localparam [FIG_W-1:0] AGE_MAX = {FIG_W{1'b1}};
  localparam [BA_W-1:0] BANK_ZERO = {BA_W{1'b0}};
  localparam [CLASS_W-1:0] CLASS_ZERO = {CLASS_W{1'b0}};
  // Counter slots: the classes at their code, then the command counter.
  localparam CNT_CMD = CLASSES;
  localparam COUNTERS = CLASSES + 1;

  wire [       CLASSES-1:0] raised;
  wire [      COUNTERS-1:0] count_event;
  wire                      first_take;
  reg  [       CLASS_W-1:0] lowest_class;

  reg  [          TS_W-1:0] ts_reg;
  reg  [       CLASSES-1:0] pulse_reg;
  reg  [       CLASSES-1:0] sticky_reg;
  wire [       CLASSES-1:0] sticky_next;
  // Counter k at bits [k*CNT_W +: CNT_W].
  reg  [COUNTERS*CNT_W-1:0] count_reg;
  wire [COUNTERS*CNT_W-1:0] count_next;
  reg                       first_valid_reg;
  reg  [       CLASS_W-1:0] first_class_reg;
  reg  [          BA_W-1:0] first_bank_reg;
  reg  [         FIG_W-1:0] first_spacing_reg;
  reg  [          TS_W-1:0] first_ts_reg;
  reg                       first_valid_next;
  reg  [       CLASS_W-1:0] first_class_next;
  reg  [          BA_W-1:0] first_bank_next;
  reg  [         FIG_W-1:0] first_spacing_next;
  reg  [          TS_W-1:0] first_ts_next;
  reg  [   RULES*FIG_W-1:0] min_reg;
  wire [   RULES*FIG_W-1:0] min_next;

  assign raised      = {overflow_evt, s2_broken};
  assign count_event = {s2_cmd, raised};

  // A clear takes in this cycle's events afresh, so nothing raised in the
  // clearing cycle is lost. Counters saturate instead of wrapping, so a
  // large count never reads as a small one.
  genvar counter;
  generate
    for (counter = 0; counter < COUNTERS; counter = counter + 1) begin : g_counter
      assign count_next[counter*CNT_W+:CNT_W] = clear_sticky
          ? (count_event[counter] ? CNT_ONE : CNT_ZERO)
          : (count_event[counter] && (count_reg[counter*CNT_W+:CNT_W] != CNT_MAX))
          ? count_reg[counter*CNT_W+:CNT_W] + CNT_ONE
          : count_reg[counter*CNT_W+:CNT_W];
    end
  endgenerate

  assign sticky_next = raised | (clear_sticky ? {CLASSES{1'b0}} : sticky_reg);

  // The margin is recorded for every witnessed pair, judged or not.
  genvar rule;
  generate
    for (rule = 0; rule < RULES; rule = rule + 1) begin : g_min
      wire [FIG_W-1:0] min_base = clear_sticky ? AGE_MAX : min_reg[rule*FIG_W+:FIG_W];
      wire [FIG_W-1:0] spacing = s2_spacing_flat[rule*FIG_W+:FIG_W];
      assign min_next[rule*FIG_W+:FIG_W] = (s2_observed[rule] && (spacing < min_base))
          ? spacing : min_base;
    end
  endgenerate

  // Lowest class code wins. A dropped record always broke a rule, so the
  // capture's bank and spacing are always the record's.
  integer idx;
  always @* begin
    lowest_class = CLASS_ZERO;
    for (idx = CLASSES - 1; idx >= 0; idx = idx - 1) begin
      if (raised[idx]) begin
        lowest_class = idx[CLASS_W-1:0];
      end
    end
  end

  assign first_take = (clear_sticky || !first_valid_reg) && (|raised);

  always @* begin
    first_valid_next   = first_valid_reg;
    first_class_next   = first_class_reg;
    first_bank_next    = first_bank_reg;
    first_spacing_next = first_spacing_reg;
    first_ts_next      = first_ts_reg;
    if (first_take) begin
      first_valid_next   = 1'b1;
      first_class_next   = lowest_class;
      first_bank_next    = s2_bank;
      first_spacing_next = s2_low_spacing;
      first_ts_next      = s2_ts;
    end else if (clear_sticky) begin
      first_valid_next   = 1'b0;
      first_class_next   = CLASS_ZERO;
      first_bank_next    = BANK_ZERO;
      first_spacing_next = FIG_ZERO;
      first_ts_next      = TS_ZERO;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ts_reg            <= TS_ZERO;
      pulse_reg         <= {CLASSES{1'b0}};
      sticky_reg        <= {CLASSES{1'b0}};
      count_reg         <= {COUNTERS{CNT_ZERO}};
      first_valid_reg   <= 1'b0;
      first_class_reg   <= CLASS_ZERO;
      first_bank_reg    <= BANK_ZERO;
      first_spacing_reg <= FIG_ZERO;
      first_ts_reg      <= TS_ZERO;
      min_reg           <= {RULES{AGE_MAX}};
    end else begin
      ts_reg            <= ts_reg + TS_ONE;
      pulse_reg         <= raised;
      sticky_reg        <= sticky_next;
      count_reg         <= count_next;
      first_valid_reg   <= first_valid_next;
      first_class_reg   <= first_class_next;
      first_bank_reg    <= first_bank_next;
      first_spacing_reg <= first_spacing_next;
      first_ts_reg      <= first_ts_next;
      min_reg           <= min_next;
    end
  end

  assign ts_now            = ts_reg;
  assign err_pulse         = pulse_reg;
  assign err_sticky        = sticky_reg;
  assign err_count         = count_reg[CLASSES*CNT_W-1:0];
  assign cmd_count         = count_reg[CNT_CMD*CNT_W+:CNT_W];
  assign first_err_valid   = first_valid_reg;
  assign first_err_class   = first_class_reg;
  assign first_err_bank    = first_bank_reg;
  assign first_err_spacing = first_spacing_reg;
  assign first_err_ts      = first_ts_reg;
  assign min_spacing       = min_reg;

endmodule
