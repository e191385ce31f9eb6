// Reference model of ddr_cmd_monitor, written from the block specification
// alone: from the pins sampled at each clock edge it predicts every top-level
// output for the following cycle. It shares no code with the RTL.

typedef virtual dcm_tb_if #(
    .BANKS(TB_BANKS),
    .ROW_W(TB_ROW_W),
    .COL_W(TB_COL_W),
    .PEND_DEPTH(TB_PEND_DEPTH),
    .TS_W(TB_TS_W),
    .CNT_W(TB_CNT_W)
) dcm_vif_t;

// Encodings, as in the specification's encodings table.
typedef enum bit [1:0] {
  RM_RES_UNKNOWN = 2'd0,
  RM_RES_KNOWN   = 2'd1,
  RM_RES_CONFIG  = 2'd2
} rm_res_e;

typedef enum bit [1:0] {
  RM_BANK_UNKNOWN = 2'd0,
  RM_BANK_CLOSED  = 2'd1,
  RM_BANK_OPEN    = 2'd2
} rm_bank_state_e;

typedef enum bit [1:0] {
  RM_LIFE_FREE      = 2'd0,
  RM_LIFE_LIVE      = 2'd1,
  RM_LIFE_DONE      = 2'd2,
  RM_LIFE_ABANDONED = 2'd3
} rm_life_e;

typedef enum bit [3:0] {
  RM_REASON_NONE            = 4'd0,
  RM_REASON_PRECHARGE       = 4'd1,
  RM_REASON_PRECHARGE_ALL   = 4'd2,
  RM_REASON_DEVICE_RESET    = 4'd3,
  RM_REASON_ILLEGAL_CMD     = 4'd4,
  RM_REASON_CLOSED_BANK     = 4'd5,
  RM_REASON_DATA_CONFLICT   = 4'd6,
  RM_REASON_DATA_INCOMPLETE = 4'd7,
  RM_REASON_UNFRAMED        = 4'd8
} rm_reason_e;

typedef enum bit [3:0] {
  RM_CMD_DESELECT      = 4'd0,
  RM_CMD_NOP           = 4'd1,
  RM_CMD_ACTIVATE      = 4'd2,
  RM_CMD_READ          = 4'd3,
  RM_CMD_WRITE         = 4'd4,
  RM_CMD_PRECHARGE     = 4'd5,
  RM_CMD_PRECHARGE_ALL = 4'd6,
  RM_CMD_REFRESH       = 4'd7,
  RM_CMD_MODE_WRITE    = 4'd8,
  RM_CMD_RESERVED      = 4'd9
} rm_cmd_e;

// Error classes: bit index of err_pulse / err_sticky and first_err_class.
localparam int RM_ERR_ILLEGAL_CMD = 0;
localparam int RM_ERR_ORPHAN_DATA = 1;
localparam int RM_ERR_OVERFLOW = 2;
localparam int RM_ERR_DATA_INCOMPLETE = 3;
localparam int RM_ERR_DIVERGENCE = 4;
localparam int RM_ERR_CLASSES = 5;

// Strobes stay unjudged this long after the mode leaves UNKNOWN or a reset:
// the longest latency (15) plus the longest data phase (8 cycles).
localparam int RM_BLIND_CYCLES = 23;

// Configuration word {valid, burst code, read latency, write latency}.
localparam int RM_CFG_W = 12;

// Every DUT input as the DUT sampled it at one rising edge.
typedef struct packed {
  logic                rst_n;
  logic                ddr_reset_n;
  logic                cs_n;
  logic                ras_n;
  logic                cas_n;
  logic                we_n;
  logic [TB_BA_W-1:0]  ba;
  logic [TB_ROW_W-1:0] addr;
  logic                wrdata_en;
  logic                rddata_valid;
  logic                cfg_valid;
  logic [2:0]          cfg_burst_len;
  logic [3:0]          cfg_read_lat;
  logic [3:0]          cfg_write_lat;
  logic                clear_sticky;
  logic                m_txn_ready;
} dcm_in_sample_t;

// The report fields of m_txn_*, meaningful while m_txn_valid is high.
typedef struct packed {
  logic                m_txn_outcome;
  logic [3:0]          m_txn_reason;
  logic                m_txn_dir;
  logic [TB_BA_W-1:0]  m_txn_bank;
  logic [TB_ROW_W-1:0] m_txn_row;
  logic [1:0]          m_txn_row_flag;
  logic [TB_COL_W-1:0] m_txn_col;
  logic [2:0]          m_txn_burst_len;
  logic [1:0]          m_txn_burst_flag;
  logic [TB_TS_W-1:0]  m_txn_issue_ts;
  logic [TB_TS_W-1:0]  m_txn_end_ts;
} dcm_report_t;

// Every DUT output in one cycle: sampled from the pins, or predicted.
typedef struct packed {
  logic                m_txn_valid;
  dcm_report_t         report;
  logic [4:0]          err_pulse;
  logic [4:0]          err_sticky;
  logic [TB_CNT_W-1:0] illegal_cmd_count;
  logic [TB_CNT_W-1:0] orphan_data_count;
  logic [TB_CNT_W-1:0] overflow_count;
  logic [TB_CNT_W-1:0] data_incomplete_count;
  logic [TB_CNT_W-1:0] divergence_count;
  logic [TB_CNT_W-1:0] completed_count;
  logic [TB_CNT_W-1:0] abandoned_count;
  logic [TB_CNT_W-1:0] unjudged_strobe_count;
  logic                first_err_valid;
  logic [2:0]          first_err_class;
  logic [TB_BA_W-1:0]  first_err_bank;
  logic [TB_TS_W-1:0]  first_err_ts;
  logic                consistency_err;
  logic [TB_BA_W-1:0]  consistency_bank;
  logic [2:0]          mode_burst_len;
  logic [3:0]          mode_read_lat;
  logic [3:0]          mode_write_lat;
  logic [1:0]          mode_res;
  logic                cfg_change_pending;
  logic [TB_OCC_W-1:0] occupancy;
} dcm_out_sample_t;

// The S0 registers: the command and strobe pins of the previous edge.
typedef struct packed {
  logic                ddr_reset_n;
  logic                cs_n;
  logic                ras_n;
  logic                cas_n;
  logic                we_n;
  logic [TB_BA_W-1:0]  ba;
  logic [TB_ROW_W-1:0] addr;
  logic                wrdata_en;
  logic                rddata_valid;
} rm_s0_t;

typedef struct {
  rm_bank_state_e    state;
  bit [TB_ROW_W-1:0] row;
} rm_bank_entry_t;

// One column command as the model tracks it, from allocation to its report.
// Windows and stamps are absolute model cycles, not countdowns.
// The transaction class lives with the model that creates it.
/* verilator lint_off DECLFILENAME */
class dcm_model_txn;
  int unsigned                seq;  // issue order since the model started
  bit                         dir;  // 0 read, 1 write
  int unsigned                bank;
  bit          [TB_ROW_W-1:0] row;
  rm_res_e                    row_flag;
  bit          [TB_COL_W-1:0] col;
  bit          [         2:0] burst_len;
  rm_res_e                    burst_flag;
  int unsigned                latency;
  int unsigned                data_cycles;
  bit          [ TB_TS_W-1:0] issue_ts;
  bit          [ TB_TS_W-1:0] end_ts;
  longint                     issue_cycle;  // S1 cycle of the column command
  longint                     win_first;  // first S1 cycle of its window
  longint                     win_last;  // last S1 cycle of its window
  longint                     end_cycle;  // S1 cycle it completed or was abandoned
  longint                     load_cycle;  // S1 cycle the report register took it
  // It finished in step 2 while the register could not load or a kept slot
  // took it, so it waited as a kept slot; and how many slots were kept at the
  // start of the cycle it finished in.
  bit                         kept;
  int unsigned                kept_ahead;
  int unsigned                beats;  // strobe cycles taken so far
  rm_life_e                   life;
  rm_reason_e                 reason;

  // The snapshot taken at allocation.
  function new(int unsigned seq_in, bit dir_in, int unsigned bank_in, bit [TB_ROW_W-1:0] row_in,
               rm_res_e row_flag_in, bit [TB_COL_W-1:0] col_in, bit [2:0] burst_len_in,
               rm_res_e burst_flag_in, int unsigned latency_in, int unsigned data_cycles_in,
               bit [TB_TS_W-1:0] issue_ts_in, longint issue_cycle_in);
    this.seq         = seq_in;
    this.dir         = dir_in;
    this.bank        = bank_in;
    this.row         = row_in;
    this.row_flag    = row_flag_in;
    this.col         = col_in;
    this.burst_len   = burst_len_in;
    this.burst_flag  = burst_flag_in;
    this.latency     = latency_in;
    this.data_cycles = data_cycles_in;
    this.issue_ts    = issue_ts_in;
    this.issue_cycle = issue_cycle_in;
    end_ts           = issue_ts_in;
    end_cycle        = -1;
    load_cycle       = -1;
    kept             = 0;
    kept_ahead       = 0;
    win_first        = -1;
    win_last         = -1;
    beats            = 0;
    life             = RM_LIFE_FREE;
    reason           = RM_REASON_NONE;
  endfunction

  function bit is_finished();
    return life == RM_LIFE_DONE || life == RM_LIFE_ABANDONED;
  endfunction

  // Finished in step 2: DONE, or abandoned by a missed beat. Such a slot is
  // still in the queue only if the register did not take it in the cycle it
  // finished, so at the start of a cycle this is a kept slot.
  function bit is_kept();
    return life == RM_LIFE_DONE ||
        (life == RM_LIFE_ABANDONED && reason == RM_REASON_DATA_INCOMPLETE);
  endfunction

  function string describe();
    string text;
    text = $sformatf(
        "txn #%0d %s bank %0d row 0x%0h (%s) col 0x%0h burst %0d (%s) issue_ts %0d (cycle %0d)",
        seq,
        dir ? "WRITE" : "READ",
        bank,
        row,
        row_flag.name(),
        col,
        burst_len,
        burst_flag.name(),
        issue_ts,
        issue_cycle
    );
    if (win_first >= 0)
      text = {
        text,
        $sformatf(
            " latency %0d, %0d data cycles, window %0d..%0d, %0d beats",
            latency,
            data_cycles,
            win_first,
            win_last,
            beats
        )
      };
    text = {text, $sformatf(" %s %s", life.name(), reason.name())};
    if (end_cycle >= 0) text = {text, $sformatf(" end_ts %0d (cycle %0d)", end_ts, end_cycle)};
    if (kept) text = {text, $sformatf(" kept (%0d kept ahead when it finished)", kept_ahead)};
    if (load_cycle >= 0) text = {text, $sformatf(" reported in cycle %0d", load_cycle + 1)};
    return text;
  endfunction
endclass
/* verilator lint_on DECLFILENAME */

class dcm_ref_model;
  localparam int BANKS = TB_BANKS;
  localparam int PEND_DEPTH = TB_PEND_DEPTH;
  localparam int ROW_W = TB_ROW_W;
  localparam int COL_W = TB_COL_W;
  localparam int BA_W = TB_BA_W;
  localparam int TS_W = TB_TS_W;
  localparam int CNT_W = TB_CNT_W;
  localparam bit [CNT_W-1:0] CNT_MAX = {CNT_W{1'b1}};

  // Edges stepped so far; cycle c is the S1 cycle that ends at edge c.
  longint cycle;
  // The model predicts from the first monitor reset on: it resets every
  // control state, the configuration filter included.
  bit synced;
  string sync_note;

  // S0: pins sampled at the previous edge, acted on at this one.
  rm_s0_t s0;
  bit s0_seen;

  // Configuration path: two unreset synchronizer stages, each with a flag
  // telling whether its sample was a defined pin word; the filter and the
  // applied word; the mask of the stale synchronizer sample after a reset.
  bit [RM_CFG_W-1:0] cfg_sync1;
  bit [RM_CFG_W-1:0] cfg_sync2;
  bit [RM_CFG_W-1:0] cfg_prev;
  bit [RM_CFG_W-1:0] cfg_accepted;
  bit [RM_CFG_W-1:0] cfg_applied;
  bit cfg_sync1_known;
  bit cfg_sync2_known;
  bit cfg_stale;
  bit cfg_pending;

  // Mode in force.
  rm_res_e mode_res;
  bit [2:0] mode_bl;
  bit [3:0] mode_rl;
  bit [3:0] mode_wl;

  // Bank table (event route), keyed by bank.
  rm_bank_entry_t bank_table[int];
  // A fault was forced into the bank table and no event has rebuilt every
  // bank since: a divergence of the two routes is then expected.
  bit bank_fault;
  // Banks whose row the next comparison reads inverted.
  bit [TB_BANKS-1:0] compare_row_fault;

  // Pending work: every slot not FREE, in issue order.
  dcm_model_txn pend_q[$];
  int unsigned next_seq;

  int unsigned blind_count;
  bit [TS_W-1:0] ts;

  // Report output register.
  bit rpt_valid;
  dcm_model_txn rpt_txn;

  // Status.
  bit [4:0] err_pulse;
  bit [4:0] err_sticky;
  bit [CNT_W-1:0] err_count[RM_ERR_CLASSES];
  bit [CNT_W-1:0] completed_count;
  bit [CNT_W-1:0] abandoned_count;
  bit [CNT_W-1:0] unjudged_count;
  bit first_err_valid;
  bit [2:0] first_err_class;
  bit [BA_W-1:0] first_err_bank;
  bit [TS_W-1:0] first_err_ts;
  bit [BA_W-1:0] consistency_bank;

  // What the last step did, for the environment.
  bit last_reset_edge;
  bit last_cmd_taken;  // a command other than DESELECT/NOP acted on
  bit last_cmd_dropped;  // a column command dropped (overflow)
  dcm_model_txn last_loaded;  // report loaded at this edge, or null
  dcm_model_txn last_allocated;  // slot allocated at this edge, or null
  string model_errors[$];  // broken model invariants

  function new();
    cycle = 0;
    synced = 0;
    sync_note = "no monitor reset seen yet";
    s0_seen = 0;
    cfg_sync1_known = 0;
    cfg_sync2_known = 0;
    cfg_stale = 1;
    cfg_prev = '0;
    cfg_accepted = '0;
    cfg_applied = '0;
    next_seq = 0;
    rpt_txn = null;
    last_loaded = null;
    last_allocated = null;
    clear_state();
  endfunction

  // ---------------------------------------------------------------- helpers

  static function bit [RM_CFG_W-1:0] normalise(bit [RM_CFG_W-1:0] word);
    bit valid;
    valid = word[11] && legal_burst(word[10:8]) && word[7:4] >= 4'd2 && word[3:0] >= 4'd1;
    return valid ? word : '0;
  endfunction

  static function bit legal_burst(bit [2:0] code);
    return code >= 3'd1 && code <= 3'd4;
  endfunction

  static function rm_cmd_e decode(bit cs_n, bit ras_n, bit cas_n, bit we_n, bit addr10);
    if (cs_n) return RM_CMD_DESELECT;
    case ({
      ras_n, cas_n, we_n
    })
      3'b111:  return RM_CMD_NOP;
      3'b011:  return RM_CMD_ACTIVATE;
      3'b101:  return RM_CMD_READ;
      3'b100:  return RM_CMD_WRITE;
      3'b010:  return addr10 ? RM_CMD_PRECHARGE_ALL : RM_CMD_PRECHARGE;
      3'b001:  return RM_CMD_REFRESH;
      3'b000:  return RM_CMD_MODE_WRITE;
      default: return RM_CMD_RESERVED;
    endcase
  endfunction

  function void model_error(string msg);
    model_errors.push_back($sformatf("cycle %0d: %s", cycle, msg));
  endfunction

  function void clear_state();
    bank_fault = 0;
    compare_row_fault = '0;
    for (int bank = 0; bank < BANKS; bank++) begin
      bank_table[bank].state = RM_BANK_UNKNOWN;
      bank_table[bank].row   = '0;
    end
    pend_q.delete();
    rpt_valid = 0;
    rpt_txn = null;
    err_pulse = '0;
    err_sticky = '0;
    foreach (err_count[k]) err_count[k] = '0;
    completed_count = '0;
    abandoned_count = '0;
    unjudged_count = '0;
    first_err_valid = 0;
    first_err_class = '0;
    first_err_bank = '0;
    first_err_ts = '0;
    consistency_bank = '0;
    ts = '0;
    blind_count = RM_BLIND_CYCLES;
    mode_res = RM_RES_UNKNOWN;
    mode_bl = '0;
    mode_rl = '0;
    mode_wl = '0;
  endfunction

  function void set_mode_unknown();
    mode_res = RM_RES_UNKNOWN;
    mode_bl  = '0;
    mode_rl  = '0;
    mode_wl  = '0;
  endfunction

  // Mode from the registered accepted word: CONFIG if valid, else UNKNOWN.
  function void take_accepted_word();
    if (cfg_accepted[11]) begin
      mode_res = RM_RES_CONFIG;
      mode_bl  = cfg_accepted[10:8];
      mode_rl  = cfg_accepted[7:4];
      mode_wl  = cfg_accepted[3:0];
    end else begin
      set_mode_unknown();
    end
  endfunction

  function bit any_live();
    foreach (pend_q[i]) if (pend_q[i].life == RM_LIFE_LIVE) return 1;
    return 0;
  endfunction

  function bit any_bank_open();
    foreach (bank_table[bank]) if (bank_table[bank].state == RM_BANK_OPEN) return 1;
    return 0;
  endfunction

  function void abandon(dcm_model_txn txn, rm_reason_e why);
    txn.life      = RM_LIFE_ABANDONED;
    txn.reason    = why;
    txn.end_ts    = ts;
    txn.end_cycle = cycle;
  endfunction

  // Abandon the LIVE slots of the banks in the mask with one reason.
  function void abandon_banks(bit [BANKS-1:0] bank_mask, rm_reason_e why);
    foreach (pend_q[i])
    if (pend_q[i].life == RM_LIFE_LIVE && bank_mask[pend_q[i].bank]) abandon(pend_q[i], why);
  endfunction

  function void abandon_all_live(rm_reason_e why);
    foreach (pend_q[i]) if (pend_q[i].life == RM_LIFE_LIVE) abandon(pend_q[i], why);
  endfunction

  static function bit [CNT_W-1:0] sat_inc(bit [CNT_W-1:0] value, bit event_now);
    return (event_now && value != CNT_MAX) ? value + 1'b1 : value;
  endfunction

  // ---------------------------------------------------------------- stepping

  // One rising edge: act on the S0 pins (captured at the previous edge) and
  // the state registers, then capture this edge's pins into S0.
  function void step(dcm_in_sample_t pins);
    cycle++;
    last_reset_edge = 0;
    last_cmd_taken = 0;
    last_cmd_dropped = 0;
    last_loaded = null;
    last_allocated = null;

    if (pins.rst_n === 1'b0) begin
      monitor_reset();
    end else if (pins.rst_n !== 1'b1) begin
      lose_sync("rst_n is not 0 or 1");
    end else if (synced) begin
      if (!s0_seen || $isunknown(
              {s0.ddr_reset_n, s0.cs_n, s0.wrdata_en, s0.rddata_valid}
          ) || (!s0.cs_n && $isunknown(
              {s0.ras_n, s0.cas_n, s0.we_n, s0.ba, s0.addr}
          )))
        lose_sync("unknown value on a command or strobe pin");
      else if ($isunknown({pins.clear_sticky, pins.m_txn_ready}))
        lose_sync("unknown value on clear_sticky or m_txn_ready");
      else s1_cycle(pins.clear_sticky, pins.m_txn_ready);
    end

    advance_cfg_path({pins.cfg_valid, pins.cfg_burst_len, pins.cfg_read_lat, pins.cfg_write_lat},
                     pins.rst_n === 1'b0);
    // The pending flag is a flop equal to (accepted != applied).
    cfg_pending = cfg_accepted != cfg_applied;
    s0 = '{
        ddr_reset_n: pins.ddr_reset_n,
        cs_n: pins.cs_n,
        ras_n: pins.ras_n,
        cas_n: pins.cas_n,
        we_n: pins.we_n,
        ba: pins.ba,
        addr: pins.addr,
        wrdata_en: pins.wrdata_en,
        rddata_valid: pins.rddata_valid
    };
    s0_seen = 1;
  endfunction

  function void lose_sync(string why);
    if (synced) model_error({"model lost synchronisation: ", why});
    synced = 0;
    sync_note = why;
  endfunction

  // Synchronizer (not reset) and stability filter (reset to the invalid
  // word). In the first cycle after a reset the filter sees the invalid word
  // instead of the synchronizer's stale sample.
  function void advance_cfg_path(logic [RM_CFG_W-1:0] pin_word, bit reset_edge);
    bit [RM_CFG_W-1:0] word;
    if (reset_edge) begin
      cfg_stale    = 1;
      cfg_prev     = '0;
      cfg_accepted = '0;
    end else begin
      if (!cfg_stale && !cfg_sync2_known)
        lose_sync("an unknown configuration pin value reached the stability filter");
      word = cfg_stale ? '0 : normalise(cfg_sync2);
      if (word == cfg_prev) cfg_accepted = word;
      cfg_prev  = word;
      cfg_stale = 0;
    end
    cfg_sync2 = cfg_sync1;
    cfg_sync2_known = cfg_sync1_known;
    cfg_sync1 = pin_word;
    cfg_sync1_known = !$isunknown(pin_word);
  endfunction

  // Every control state to its reset value: the mode UNKNOWN, the applied
  // word invalid; the filter is reset at the same edge (advance_cfg_path).
  function void monitor_reset();
    last_reset_edge = 1;
    clear_state();
    cfg_applied = '0;
    synced = 1;
    sync_note = "";
  endfunction

  // The transaction route against the event route, on registered state.
  function void check_consistency(output bit diverged, output int unsigned first_bank);
    diverged   = 0;
    first_bank = BANKS;
    foreach (pend_q[i]) begin
      dcm_model_txn   txn;
      rm_bank_entry_t entry;
      bit             bad;
      txn = pend_q[i];
      if (txn.life != RM_LIFE_LIVE) continue;
      entry = bank_table[txn.bank];
      if (compare_row_fault[txn.bank]) entry.row = ~entry.row;
      bad = entry.state == RM_BANK_CLOSED;
      if (txn.row_flag == RM_RES_KNOWN)
        bad |= entry.state == RM_BANK_UNKNOWN ||
            (entry.state == RM_BANK_OPEN && entry.row != txn.row);
      if (bad) begin
        diverged = 1;
        if (txn.bank < first_bank) first_bank = txn.bank;
      end
    end
    compare_row_fault = '0;
    if (diverged && !bank_fault)
      model_error($sformatf("the model's own bank routes disagree on bank %0d", first_bank));
  endfunction

  // The faults the bench forces into the design, taken before the S1 cycle in
  // which the design first sees them: banks CLOSED in the bank table from now
  // on, rows inverted in that cycle's comparison only.
  function void inject_bank_fault(bit [BANKS-1:0] closed_banks, bit [BANKS-1:0] row_banks);
    for (int bank = 0; bank < BANKS; bank++)
    if (closed_banks[bank]) bank_table[bank].state = RM_BANK_CLOSED;
    compare_row_fault = row_banks;
    bank_fault = 1;
  endfunction

  function void s1_cycle(bit clear_sticky, bit m_txn_ready);
    bit           [4:0] raised;
    int unsigned        raised_bank        [RM_ERR_CLASSES];
    bit                 unjudged;
    bit                 dev_reset;
    bit                 judged;
    bit                 pending_at_start;
    bit                 mr0_write_legal;
    bit                 mode_write_illegal;
    int unsigned        free_at_start;
    int unsigned        blind_next;
    dcm_model_txn       finishing;
    dcm_model_txn       oldest_finished;
    dcm_model_txn       oldest_kept;
    int unsigned        kept_at_start;
    dcm_model_txn       pick;
    bit                 completed_evt;
    bit                 abandoned_evt;

    raised = '0;
    foreach (raised_bank[k]) raised_bank[k] = 0;
    unjudged = 0;
    mr0_write_legal = 0;
    mode_write_illegal = 0;
    finishing = null;
    oldest_finished = null;
    oldest_kept = null;
    kept_at_start = 0;
    completed_evt = 0;
    abandoned_evt = 0;

    dev_reset = !s0.ddr_reset_n;
    judged = !dev_reset && mode_res != RM_RES_UNKNOWN && blind_count == 0;
    pending_at_start = cfg_accepted != cfg_applied;
    free_at_start = PEND_DEPTH - pend_q.size();
    blind_next = (dev_reset || mode_res == RM_RES_UNKNOWN) ? RM_BLIND_CYCLES :
        (blind_count > 0 ? blind_count - 1 : 0);
    if (pend_q.size() > PEND_DEPTH) model_error("more slots in use than PEND_DEPTH");

    // Both routes are compared on the registered state of this cycle.
    check_consistency(raised[RM_ERR_DIVERGENCE], raised_bank[RM_ERR_DIVERGENCE]);

    // Oldest finished slot and oldest kept slot at the start of the cycle, by
    // issue order (the order of the column commands).
    foreach (pend_q[i]) begin
      if (pend_q[i].is_finished() && oldest_finished == null) oldest_finished = pend_q[i];
      if (pend_q[i].is_kept()) begin
        if (oldest_kept == null) oldest_kept = pend_q[i];
        kept_at_start++;
      end
    end

    if (dev_reset) begin
      // Step 1: observed device reset; steps 2 to 4 do nothing.
      abandon_all_live(RM_REASON_DEVICE_RESET);
      foreach (bank_table[bank]) bank_table[bank].state = RM_BANK_CLOSED;
      bank_fault = 0;
      take_accepted_word();
      cfg_applied = cfg_accepted;
      unjudged = s0.wrdata_en || s0.rddata_valid;
    end else begin
      step_strobes(judged, finishing, raised, raised_bank, unjudged);
      step_command(free_at_start, raised, raised_bank, mr0_write_legal, mode_write_illegal);
      // Step 4: a pending configuration request.
      if (!mr0_write_legal) begin
        if (mode_write_illegal) set_mode_unknown();
        if (pending_at_start && !any_live()) begin
          cfg_applied = cfg_accepted;
          if (cfg_accepted[11]) take_accepted_word();
          else if (mode_res == RM_RES_CONFIG) set_mode_unknown();
        end
      end
    end
    blind_count = blind_next;

    // Report register, in a cycle where it can load: (1) the oldest kept slot,
    // (2) else the transaction finishing in step 2 (its last beat or its
    // missed beat), loaded directly, (3) else the oldest slot finished at the
    // start of the cycle (abandoned by a command or a device reset), (4) else
    // valid goes low. A loaded slot is FREE from the next cycle. A transaction
    // finishing in step 2 that is not loaded now waits in its slot, kept, as
    // DONE or ABANDONED DATA_INCOMPLETE.
    if (finishing != null) finishing.kept_ahead = kept_at_start;
    if (!rpt_valid || m_txn_ready) begin
      if (oldest_kept != null) pick = oldest_kept;
      else if (finishing != null) pick = finishing;
      else pick = oldest_finished;
      if (pick != null) begin
        rpt_valid = 1;
        rpt_txn = pick;
        pick.load_cycle = cycle;
        last_loaded = pick;
        completed_evt = pick.life == RM_LIFE_DONE;
        abandoned_evt = pick.life == RM_LIFE_ABANDONED;
        foreach (pend_q[i])
        if (pend_q[i] == pick) begin
          pend_q.delete(i);
          break;
        end
      end else begin
        rpt_valid = 0;
        rpt_txn   = null;
      end
    end
    if (finishing != null && finishing.load_cycle != cycle) finishing.kept = 1;

    update_status(raised, raised_bank, unjudged, completed_evt, abandoned_evt, clear_sticky);
    ts = ts + 1'b1;
  endfunction

  // Step 2: this cycle's strobes against the active window. `finishing` is
  // the transaction this step ends: complete on its last beat, or abandoned
  // DATA_INCOMPLETE on a missed beat; null when neither.
  function void step_strobes(input bit judged, output dcm_model_txn finishing,
                             inout bit [4:0] raised, inout int unsigned raised_bank[RM_ERR_CLASSES],
                             inout bit unjudged);
    dcm_model_txn active   [$];
    bit           wr_owned;
    bit           rd_owned;
    finishing = null;
    wr_owned  = 0;
    rd_owned  = 0;
    active    = pend_q.find(item) with (item.life == RM_LIFE_LIVE && item.win_first <= cycle);
    if (active.size() > 1) model_error("more than one active window");
    foreach (pend_q[i])
    if (pend_q[i].life == RM_LIFE_LIVE && pend_q[i].win_last < cycle)
      model_error({"LIVE past its window: ", pend_q[i].describe()});
    if (active.size() > 0) begin
      dcm_model_txn txn;
      bit           strobe;
      txn    = active[0];
      strobe = txn.dir ? s0.wrdata_en : s0.rddata_valid;
      if (strobe) begin
        if (txn.dir) wr_owned = 1;
        else rd_owned = 1;
        txn.beats++;
        if (cycle == txn.win_last) begin
          txn.life      = RM_LIFE_DONE;
          txn.reason    = RM_REASON_NONE;
          txn.end_ts    = ts;
          txn.end_cycle = cycle;
          finishing     = txn;
        end
      end else begin
        abandon(txn, RM_REASON_DATA_INCOMPLETE);
        finishing = txn;
        raised[RM_ERR_DATA_INCOMPLETE] = 1;
        raised_bank[RM_ERR_DATA_INCOMPLETE] = txn.bank;
      end
    end
    if ((s0.wrdata_en && !wr_owned) || (s0.rddata_valid && !rd_owned)) begin
      if (judged) begin
        raised[RM_ERR_ORPHAN_DATA] = 1;
        raised_bank[RM_ERR_ORPHAN_DATA] = 0;
      end else begin
        unjudged = 1;
      end
    end
  endfunction

  // Step 3: the command against bank state and the slots LIVE after step 2.
  function void step_command(input int unsigned free_at_start, inout bit [4:0] raised,
                             inout int unsigned raised_bank[RM_ERR_CLASSES],
                             output bit mr0_write_legal, output bit mode_write_illegal);
    rm_cmd_e                 kind;
    int unsigned             bank;
    bit          [ROW_W-1:0] addr;
    bit                      illegal;
    bit          [BANKS-1:0] open_mask;
    kind = decode(s0.cs_n, s0.ras_n, s0.cas_n, s0.we_n, s0.addr[10]);
    bank = 32'(s0.ba);
    addr = s0.addr;
    illegal = 0;
    mr0_write_legal = 0;
    mode_write_illegal = 0;
    last_cmd_taken = kind != RM_CMD_DESELECT && kind != RM_CMD_NOP;
    open_mask = '0;
    foreach (bank_table[b]) open_mask[b] = bank_table[b].state == RM_BANK_OPEN;

    case (kind)
      RM_CMD_ACTIVATE: begin
        if (bank_table[bank].state == RM_BANK_OPEN) begin
          illegal = 1;
          abandon_banks(BANKS'(1) << bank, RM_REASON_ILLEGAL_CMD);
          bank_table[bank].state = RM_BANK_UNKNOWN;
        end else begin
          bank_table[bank].state = RM_BANK_OPEN;
          bank_table[bank].row   = addr;
        end
      end
      RM_CMD_READ, RM_CMD_WRITE: begin
        column_command(kind == RM_CMD_WRITE, bank, addr[COL_W-1:0], free_at_start, raised,
                       raised_bank, illegal);
      end
      RM_CMD_PRECHARGE: begin
        abandon_banks(BANKS'(1) << bank, RM_REASON_PRECHARGE);
        bank_table[bank].state = RM_BANK_CLOSED;
      end
      RM_CMD_PRECHARGE_ALL: begin
        abandon_all_live(RM_REASON_PRECHARGE_ALL);
        foreach (bank_table[b]) bank_table[b].state = RM_BANK_CLOSED;
        bank_fault = 0;
      end
      RM_CMD_REFRESH: begin
        if (open_mask != '0) begin
          illegal = 1;
          abandon_banks(open_mask, RM_REASON_ILLEGAL_CMD);
          foreach (bank_table[b]) if (open_mask[b]) bank_table[b].state = RM_BANK_UNKNOWN;
        end
      end
      RM_CMD_MODE_WRITE: begin
        bit reserved;
        reserved = bank == 0 &&
            !(legal_burst(addr[2:0]) && addr[6:3] >= 4'd2 && addr[10:7] >= 4'd1);
        if (open_mask != '0 || any_live() || reserved) begin
          illegal = 1;
          abandon_all_live(RM_REASON_ILLEGAL_CMD);
          mode_write_illegal = 1;
        end else if (bank == 0) begin
          mr0_write_legal = 1;
          mode_res = RM_RES_KNOWN;
          mode_bl = addr[2:0];
          mode_rl = addr[6:3];
          mode_wl = addr[10:7];
          // A legal mode write discards a pending configuration request.
          cfg_applied = cfg_accepted;
        end
      end
      RM_CMD_RESERVED: begin
        illegal = 1;
        abandon_all_live(RM_REASON_ILLEGAL_CMD);
        foreach (bank_table[b]) bank_table[b].state = RM_BANK_UNKNOWN;
      end
      default: ;
    endcase

    if (illegal) begin
      raised[RM_ERR_ILLEGAL_CMD] = 1;
      raised_bank[RM_ERR_ILLEGAL_CMD] = bank;
    end
  endfunction

  // Classification of a READ or WRITE, first match wins.
  function void column_command(input bit dir, input int unsigned bank, input bit [COL_W-1:0] col,
                               input int unsigned free_at_start, inout bit [4:0] raised,
                               inout int unsigned raised_bank[RM_ERR_CLASSES], inout bit illegal);
    rm_bank_entry_t entry;
    bit             bank_closed;
    bit             unframed;
    bit             overlap;
    int unsigned    latency;
    int unsigned    data_cycles;
    longint         first;
    longint         last;
    dcm_model_txn   txn;

    entry       = bank_table[bank];
    bank_closed = entry.state == RM_BANK_CLOSED;
    unframed    = mode_res == RM_RES_UNKNOWN;
    latency     = dir ? 32'(mode_wl) : 32'(mode_rl);
    data_cycles = unframed ? 0 : (1 << (mode_bl - 1));
    first       = cycle + longint'(latency);
    last        = first + longint'(data_cycles) - 1;
    overlap     = 0;
    if (!bank_closed && !unframed)
      foreach (pend_q[i])
      if (pend_q[i].life == RM_LIFE_LIVE && pend_q[i].win_first <= last &&
          first <= pend_q[i].win_last)
        overlap = 1;

    // The error classes are raised whatever the slot outcome.
    if (bank_closed || overlap) illegal = 1;
    if (free_at_start == 0) begin
      raised[RM_ERR_OVERFLOW] = 1;
      raised_bank[RM_ERR_OVERFLOW] = bank;
      last_cmd_dropped = 1;
      last_cmd_taken = 0;
      return;
    end

    // Snapshot: the row only from an OPEN bank, the mode in force.
    if (entry.state == RM_BANK_OPEN)
      txn = new(
          next_seq,
          dir,
          bank,
          entry.row,
          RM_RES_KNOWN,
          col,
          mode_bl,
          mode_res,
          latency,
          data_cycles,
          ts,
          cycle
      );
    else
      txn = new(
          next_seq,
          dir,
          bank,
          '0,
          RM_RES_UNKNOWN,
          col,
          mode_bl,
          mode_res,
          latency,
          data_cycles,
          ts,
          cycle
      );
    next_seq++;
    if (bank_closed) abandon(txn, RM_REASON_CLOSED_BANK);
    else if (unframed) abandon(txn, RM_REASON_UNFRAMED);
    else if (overlap) abandon(txn, RM_REASON_DATA_CONFLICT);
    else begin
      txn.life      = RM_LIFE_LIVE;
      txn.win_first = first;
      txn.win_last  = last;
    end
    pend_q.push_back(txn);
    last_allocated = txn;
  endfunction

  function void update_status(bit [4:0] raised, int unsigned raised_bank[RM_ERR_CLASSES],
                              bit unjudged, bit completed_evt, bit abandoned_evt, bit clear);
    bit first_divergence;
    first_divergence = raised[RM_ERR_DIVERGENCE] && (clear || !err_sticky[RM_ERR_DIVERGENCE]);
    err_pulse = raised;
    if (clear) begin
      // A clear takes this cycle's events in afresh.
      err_sticky = raised;
      foreach (err_count[k]) err_count[k] = raised[k] ? 1 : 0;
      completed_count = completed_evt ? 1 : 0;
      abandoned_count = abandoned_evt ? 1 : 0;
      unjudged_count = unjudged ? 1 : 0;
      first_err_valid = 0;
      first_err_class = '0;
      first_err_bank = '0;
      first_err_ts = '0;
      consistency_bank = '0;
    end else begin
      err_sticky = err_sticky | raised;
      foreach (err_count[k]) err_count[k] = sat_inc(err_count[k], raised[k]);
      completed_count = sat_inc(completed_count, completed_evt);
      abandoned_count = sat_inc(abandoned_count, abandoned_evt);
      unjudged_count  = sat_inc(unjudged_count, unjudged);
    end
    if (!first_err_valid && raised != '0) begin
      first_err_valid = 1;
      for (int k = RM_ERR_CLASSES - 1; k >= 0; k--)
      if (raised[k]) begin
        first_err_class = 3'(k);
        first_err_bank  = BA_W'(raised_bank[k]);
      end
      first_err_ts = ts;
    end
    if (first_divergence) consistency_bank = BA_W'(raised_bank[RM_ERR_DIVERGENCE]);
  endfunction

  // ---------------------------------------------------------------- outputs

  // Report fields of a transaction as the output register shows them.
  static function dcm_report_t report_fields(dcm_model_txn txn);
    dcm_report_t out;
    out.m_txn_outcome    = txn.life == RM_LIFE_ABANDONED;
    out.m_txn_reason     = txn.reason;
    out.m_txn_dir        = txn.dir;
    out.m_txn_bank       = BA_W'(txn.bank);
    out.m_txn_row        = txn.row_flag == RM_RES_UNKNOWN ? '0 : txn.row;
    out.m_txn_row_flag   = txn.row_flag;
    out.m_txn_col        = txn.col;
    out.m_txn_burst_len  = txn.burst_flag == RM_RES_UNKNOWN ? '0 : txn.burst_len;
    out.m_txn_burst_flag = txn.burst_flag;
    out.m_txn_issue_ts   = txn.issue_ts;
    out.m_txn_end_ts     = txn.end_ts;
    return out;
  endfunction

  // Every output in the cycle after the last edge stepped.
  function dcm_out_sample_t outputs();
    dcm_out_sample_t out;
    out = '0;
    out.m_txn_valid = rpt_valid;
    if (rpt_valid) out.report = report_fields(rpt_txn);
    out.err_pulse             = err_pulse;
    out.err_sticky            = err_sticky;
    out.illegal_cmd_count     = err_count[RM_ERR_ILLEGAL_CMD];
    out.orphan_data_count     = err_count[RM_ERR_ORPHAN_DATA];
    out.overflow_count        = err_count[RM_ERR_OVERFLOW];
    out.data_incomplete_count = err_count[RM_ERR_DATA_INCOMPLETE];
    out.divergence_count      = err_count[RM_ERR_DIVERGENCE];
    out.completed_count       = completed_count;
    out.abandoned_count       = abandoned_count;
    out.unjudged_strobe_count = unjudged_count;
    out.first_err_valid       = first_err_valid;
    out.first_err_class       = first_err_class;
    out.first_err_bank        = first_err_bank;
    out.first_err_ts          = first_err_ts;
    out.consistency_err       = err_sticky[RM_ERR_DIVERGENCE];
    out.consistency_bank      = consistency_bank;
    out.mode_burst_len        = mode_bl;
    out.mode_read_lat         = mode_rl;
    out.mode_write_lat        = mode_wl;
    out.mode_res              = mode_res;
    out.cfg_change_pending    = cfg_pending;
    out.occupancy             = TB_OCC_W'(pend_q.size());
    return out;
  endfunction

  // What the last edge did, for the environment.
  function bit reset_edge();
    return last_reset_edge;
  endfunction

  function bit command_taken();
    return last_cmd_taken;
  endfunction

  function bit command_dropped();
    return last_cmd_dropped;
  endfunction

  function dcm_model_txn loaded_report();
    return last_loaded;
  endfunction

  function dcm_model_txn allocated_txn();
    return last_allocated;
  endfunction

  function string sync_status();
    return synced ? "synchronised" : {"not synchronised: ", sync_note};
  endfunction

  function rm_bank_state_e bank_state(int unsigned bank);
    return bank_table[bank].state;
  endfunction

  function int unsigned live_count();
    int unsigned count;
    count = 0;
    foreach (pend_q[i]) if (pend_q[i].life == RM_LIFE_LIVE) count++;
    return count;
  endfunction
endclass
