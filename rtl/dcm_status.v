// dcm_status: the cycle time stamp, per error class a pulse, a sticky flag and
// a saturating counter, report counters, first-error capture and the sticky
// consistency pin; clear_sticky clears all but the time stamp.
module dcm_status #(
    parameter BA_W  = 4,
    parameter TS_W  = 16,
    parameter CNT_W = 16
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             clear_sticky,
    input  wire [ BA_W-1:0] cmd_bank,
    input  wire             illegal_evt,
    input  wire             conflict_evt,
    input  wire             orphan_evt,
    input  wire             overflow_evt,
    input  wire             incomplete_evt,
    input  wire [ BA_W-1:0] incomplete_bank,
    input  wire             divergence_evt,
    input  wire [ BA_W-1:0] divergence_bank,
    input  wire             rpt_load,
    input  wire             rpt_abandoned,
    input  wire             unjudged_evt,
    output wire [ TS_W-1:0] ts_now,
    output wire [      4:0] err_pulse,
    output wire [      4:0] err_sticky,
    output wire [CNT_W-1:0] illegal_cmd_count,
    output wire [CNT_W-1:0] orphan_data_count,
    output wire [CNT_W-1:0] overflow_count,
    output wire [CNT_W-1:0] data_incomplete_count,
    output wire [CNT_W-1:0] divergence_count,
    output wire [CNT_W-1:0] completed_count,
    output wire [CNT_W-1:0] abandoned_count,
    output wire [CNT_W-1:0] unjudged_strobe_count,
    output wire             first_err_valid,
    output wire [      2:0] first_err_class,
    output wire [ BA_W-1:0] first_err_bank,
    output wire [ TS_W-1:0] first_err_ts,
    output wire             consistency_err,
    output wire [ BA_W-1:0] consistency_bank
);

  `include "dcm_defs.vh"

  // Counter slots: the error classes at their class index, then the report
  // and blind-interval counters.
  localparam CNT_COMPLETED = ERR_CLASSES;
  localparam CNT_ABANDONED = ERR_CLASSES + 1;
  localparam CNT_UNJUDGED = ERR_CLASSES + 2;
  localparam COUNTERS = ERR_CLASSES + 3;

  localparam [CNT_W-1:0] CNT_ZERO = {CNT_W{1'b0}};
  localparam [CNT_W-1:0] CNT_ONE = {{(CNT_W - 1) {1'b0}}, 1'b1};
  localparam [CNT_W-1:0] CNT_MAX = {CNT_W{1'b1}};
  localparam [TS_W-1:0] TS_ZERO = {TS_W{1'b0}};
  localparam [TS_W-1:0] TS_ONE = {{(TS_W - 1) {1'b0}}, 1'b1};
  localparam [BA_W-1:0] BANK_ZERO = {BA_W{1'b0}};
  localparam [ERR_CLASS_W-1:0] CLASS_ZERO = {ERR_CLASS_W{1'b0}};
  localparam [ERR_CLASS_W-1:0] CLASS_ILLEGAL_CMD = ERR_ILLEGAL_CMD;
  localparam [ERR_CLASS_W-1:0] CLASS_ORPHAN_DATA = ERR_ORPHAN_DATA;
  localparam [ERR_CLASS_W-1:0] CLASS_OVERFLOW = ERR_OVERFLOW;
  localparam [ERR_CLASS_W-1:0] CLASS_DATA_INCOMPLETE = ERR_DATA_INCOMPLETE;
  localparam [ERR_CLASS_W-1:0] CLASS_DIVERGENCE = ERR_DIVERGENCE;

  // Classes raised in this S1 cycle, bit = class index.
  wire [   ERR_CLASSES-1:0] err_raised;
  wire [      COUNTERS-1:0] count_event;
  wire                      first_err_take;

  reg  [          TS_W-1:0] ts_reg;
  reg  [   ERR_CLASSES-1:0] err_pulse_reg;
  reg  [   ERR_CLASSES-1:0] err_sticky_reg;
  reg  [   ERR_CLASSES-1:0] err_sticky_next;
  // Counter k at bits [k*CNT_W +: CNT_W].
  reg  [COUNTERS*CNT_W-1:0] count_reg;
  wire [COUNTERS*CNT_W-1:0] count_next;
  reg                       first_err_valid_reg;
  reg  [   ERR_CLASS_W-1:0] first_err_class_reg;
  reg  [          BA_W-1:0] first_err_bank_reg;
  reg  [          TS_W-1:0] first_err_ts_reg;
  reg                       first_err_valid_next;
  reg  [   ERR_CLASS_W-1:0] first_err_class_next;
  reg  [          BA_W-1:0] first_err_bank_next;
  reg  [          TS_W-1:0] first_err_ts_next;
  // Class and bank of the lowest-index class raised this cycle.
  reg  [   ERR_CLASS_W-1:0] lowest_class;
  reg  [          BA_W-1:0] lowest_bank;
  reg  [          BA_W-1:0] consistency_bank_reg;
  reg  [          BA_W-1:0] consistency_bank_next;

  assign err_raised[ERR_ILLEGAL_CMD] = illegal_evt || conflict_evt;
  assign err_raised[ERR_ORPHAN_DATA] = orphan_evt;
  assign err_raised[ERR_OVERFLOW] = overflow_evt;
  assign err_raised[ERR_DATA_INCOMPLETE] = incomplete_evt;
  assign err_raised[ERR_DIVERGENCE] = divergence_evt;

  assign count_event[ERR_CLASSES-1:0] = err_raised;
  assign count_event[CNT_COMPLETED] = rpt_load && !rpt_abandoned;
  assign count_event[CNT_ABANDONED] = rpt_load && rpt_abandoned;
  assign count_event[CNT_UNJUDGED] = unjudged_evt;

  // A clear takes in this cycle's events afresh, so nothing raised in the
  // clearing cycle is lost. Counters saturate instead of wrapping, so a
  // large count never reads as a small one.
  genvar counter;
  generate
    for (counter = 0; counter < COUNTERS; counter = counter + 1) begin : g_counter
      wire [CNT_W-1:0] count_cur = count_reg[counter*CNT_W+:CNT_W];
      assign count_next[counter*CNT_W+:CNT_W] =
          clear_sticky ? (count_event[counter] ? CNT_ONE : CNT_ZERO)
          : (count_event[counter] && (count_cur != CNT_MAX)) ? count_cur + CNT_ONE
          : count_cur;
    end
  endgenerate

  always @* begin
    err_sticky_next = err_raised | (clear_sticky ? {ERR_CLASSES{1'b0}} : err_sticky_reg);
  end

  // Lowest class index wins; its bank follows the class (the command's bank,
  // none for orphan data, the slot's bank, the lowest divergent bank).
  always @* begin
    lowest_class = CLASS_ZERO;
    lowest_bank  = BANK_ZERO;
    if (err_raised[ERR_ILLEGAL_CMD]) begin
      lowest_class = CLASS_ILLEGAL_CMD;
      lowest_bank  = cmd_bank;
    end else if (err_raised[ERR_ORPHAN_DATA]) begin
      lowest_class = CLASS_ORPHAN_DATA;
      lowest_bank  = BANK_ZERO;
    end else if (err_raised[ERR_OVERFLOW]) begin
      lowest_class = CLASS_OVERFLOW;
      lowest_bank  = cmd_bank;
    end else if (err_raised[ERR_DATA_INCOMPLETE]) begin
      lowest_class = CLASS_DATA_INCOMPLETE;
      lowest_bank  = incomplete_bank;
    end else if (err_raised[ERR_DIVERGENCE]) begin
      lowest_class = CLASS_DIVERGENCE;
      lowest_bank  = divergence_bank;
    end
  end

  assign first_err_take = (clear_sticky || !first_err_valid_reg) && (|err_raised);

  always @* begin
    first_err_valid_next = first_err_valid_reg;
    first_err_class_next = first_err_class_reg;
    first_err_bank_next  = first_err_bank_reg;
    first_err_ts_next    = first_err_ts_reg;
    if (first_err_take) begin
      first_err_valid_next = 1'b1;
      first_err_class_next = lowest_class;
      first_err_bank_next  = lowest_bank;
      first_err_ts_next    = ts_reg;
    end else if (clear_sticky) begin
      first_err_valid_next = 1'b0;
      first_err_class_next = CLASS_ZERO;
      first_err_bank_next  = BANK_ZERO;
      first_err_ts_next    = TS_ZERO;
    end
  end

  // The divergent bank is captured with the first divergence since a clear,
  // the same condition that sets the divergence sticky flag from clear.
  always @* begin
    consistency_bank_next = consistency_bank_reg;
    if (err_raised[ERR_DIVERGENCE] && (clear_sticky || !err_sticky_reg[ERR_DIVERGENCE])) begin
      consistency_bank_next = divergence_bank;
    end else if (clear_sticky) begin
      consistency_bank_next = BANK_ZERO;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ts_reg               <= TS_ZERO;
      err_pulse_reg        <= {ERR_CLASSES{1'b0}};
      err_sticky_reg       <= {ERR_CLASSES{1'b0}};
      count_reg            <= {COUNTERS{CNT_ZERO}};
      first_err_valid_reg  <= 1'b0;
      first_err_class_reg  <= CLASS_ZERO;
      first_err_bank_reg   <= BANK_ZERO;
      first_err_ts_reg     <= TS_ZERO;
      consistency_bank_reg <= BANK_ZERO;
    end else begin
      ts_reg               <= ts_reg + TS_ONE;
      err_pulse_reg        <= err_raised;
      err_sticky_reg       <= err_sticky_next;
      count_reg            <= count_next;
      first_err_valid_reg  <= first_err_valid_next;
      first_err_class_reg  <= first_err_class_next;
      first_err_bank_reg   <= first_err_bank_next;
      first_err_ts_reg     <= first_err_ts_next;
      consistency_bank_reg <= consistency_bank_next;
    end
  end

  assign ts_now                = ts_reg;
  assign err_pulse             = err_pulse_reg;
  assign err_sticky            = err_sticky_reg;
  assign illegal_cmd_count     = count_reg[ERR_ILLEGAL_CMD*CNT_W+:CNT_W];
  assign orphan_data_count     = count_reg[ERR_ORPHAN_DATA*CNT_W+:CNT_W];
  assign overflow_count        = count_reg[ERR_OVERFLOW*CNT_W+:CNT_W];
  assign data_incomplete_count = count_reg[ERR_DATA_INCOMPLETE*CNT_W+:CNT_W];
  assign divergence_count      = count_reg[ERR_DIVERGENCE*CNT_W+:CNT_W];
  assign completed_count       = count_reg[CNT_COMPLETED*CNT_W+:CNT_W];
  assign abandoned_count       = count_reg[CNT_ABANDONED*CNT_W+:CNT_W];
  assign unjudged_strobe_count = count_reg[CNT_UNJUDGED*CNT_W+:CNT_W];
  assign first_err_valid       = first_err_valid_reg;
  assign first_err_class       = first_err_class_reg;
  assign first_err_bank        = first_err_bank_reg;
  assign first_err_ts          = first_err_ts_reg;
  // The consistency pin is the divergence class's sticky flag itself.
  assign consistency_err       = err_sticky_reg[ERR_DIVERGENCE];
  assign consistency_bank      = consistency_bank_reg;

endmodule
