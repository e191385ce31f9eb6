// Stimulus of the top-level bench: a memory-controller model that drives
// legal command streams with their data phases, knobs that inject every kind
// of bad input, and a view of what the monitor must make of what was driven.

// Several small classes share this file, and their members are written and
// read through handles, which the lint's driven/used analysis does not follow.
/* verilator lint_off DECLFILENAME */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */

// Command kinds, bank states, resolutions, life and reasons as numbered in
// the specification's encodings table.
localparam int STIM_K_DESELECT = 0;
localparam int STIM_K_NOP = 1;
localparam int STIM_K_ACTIVATE = 2;
localparam int STIM_K_READ = 3;
localparam int STIM_K_WRITE = 4;
localparam int STIM_K_PRECHARGE = 5;
localparam int STIM_K_PRECHARGE_ALL = 6;
localparam int STIM_K_REFRESH = 7;
localparam int STIM_K_MODE_WRITE = 8;
localparam int STIM_K_RESERVED = 9;

localparam bit [1:0] STIM_BS_UNKNOWN = 2'd0;
localparam bit [1:0] STIM_BS_CLOSED = 2'd1;
localparam bit [1:0] STIM_BS_OPEN = 2'd2;

localparam bit [1:0] STIM_RES_UNKNOWN = 2'd0;
localparam bit [1:0] STIM_RES_KNOWN = 2'd1;
localparam bit [1:0] STIM_RES_CONFIG = 2'd2;

localparam bit [1:0] STIM_LIFE_FREE = 2'd0;
localparam bit [1:0] STIM_LIFE_LIVE = 2'd1;
localparam bit [1:0] STIM_LIFE_DONE = 2'd2;
localparam bit [1:0] STIM_LIFE_ABANDONED = 2'd3;

localparam bit [3:0] STIM_R_NONE = 4'd0;
localparam bit [3:0] STIM_R_PRECHARGE = 4'd1;
localparam bit [3:0] STIM_R_PRECHARGE_ALL = 4'd2;
localparam bit [3:0] STIM_R_DEVICE_RESET = 4'd3;
localparam bit [3:0] STIM_R_ILLEGAL_CMD = 4'd4;
localparam bit [3:0] STIM_R_CLOSED_BANK = 4'd5;
localparam bit [3:0] STIM_R_DATA_CONFLICT = 4'd6;
localparam bit [3:0] STIM_R_DATA_INCOMPLETE = 4'd7;
localparam bit [3:0] STIM_R_UNFRAMED = 4'd8;

// Rows of the legality and column-classification tables, as the stimulus
// drove them; the coverage model samples these.
localparam int STIM_ROW_ACT_OPEN = 0;
localparam int STIM_ROW_ACT_CLOSED = 1;
localparam int STIM_ROW_ACT_UNKNOWN = 2;
localparam int STIM_ROW_COL_OPEN = 3;
localparam int STIM_ROW_COL_UNKNOWN = 4;
localparam int STIM_ROW_COL_CLOSED = 5;
localparam int STIM_ROW_PRE = 6;
localparam int STIM_ROW_PRE_LIVE = 7;
localparam int STIM_ROW_PREA = 8;
localparam int STIM_ROW_PREA_LIVE = 9;
localparam int STIM_ROW_REF_LEGAL = 10;
localparam int STIM_ROW_REF_OPEN = 11;
localparam int STIM_ROW_MRS_OPEN = 12;
localparam int STIM_ROW_MRS_LIVE = 13;
localparam int STIM_ROW_MRS_RESERVED = 14;
localparam int STIM_ROW_MRS_MR0 = 15;
localparam int STIM_ROW_MRS_OTHER = 16;
localparam int STIM_ROW_RESERVED = 17;
localparam int STIM_ROW_DESELECT = 18;
localparam int STIM_ROW_NOP = 19;
localparam int STIM_ROW_COL_OVERFLOW = 20;
localparam int STIM_ROW_COL_UNFRAMED = 21;
localparam int STIM_ROW_COL_CONFLICT = 22;
localparam int STIM_ROW_COL_LIVE = 23;
localparam int STIM_ROW_DEVICE_RESET = 24;
localparam int STIM_ROWS = 25;

// Configuration word {valid, burst code, read latency, write latency}, the
// layout of the cfg_* pins.
typedef bit [11:0] stim_cfg_t;

function automatic stim_cfg_t stim_cfg(bit valid, bit [2:0] bl, bit [3:0] rl, bit [3:0] wl);
  return {valid, bl, rl, wl};
endfunction

function automatic bit stim_fields_legal(bit [2:0] bl, bit [3:0] rl, bit [3:0] wl);
  return bl >= 3'd1 && bl <= 3'd4 && rl >= 4'd2 && wl >= 4'd1;
endfunction

// A word with a reserved field counts as cfg_valid low; an invalid word is
// all zeros after normalisation.
function automatic stim_cfg_t stim_cfg_norm(stim_cfg_t raw);
  if (raw[11] && stim_fields_legal(raw[10:8], raw[7:4], raw[3:0])) return raw;
  return '0;
endfunction

function automatic int stim_cycles_of(bit [2:0] bl);
  return 1 << (int'(bl) - 1);
endfunction

// Everything the bench drives in one pin cycle.
typedef struct packed {
  bit                rst_n;
  bit                reset_n;
  bit                cs_n;
  bit                ras_n;
  bit                cas_n;
  bit                we_n;
  bit [TB_BA_W-1:0]  ba;
  bit [TB_ROW_W-1:0] addr;
  bit                wr;
  bit                rd;
  stim_cfg_t         cfg;
  bit                clear;
  bit                ready;
} stim_pins_t;

// Rates of the stimulus, in parts per thousand per cycle unless noted.
class dcm_stim_knobs;
  int unsigned cmd_rate = 700;  // a command (not NOP/DESELECT) this cycle
  int unsigned deselect_share = 500;  // of idle cycles, DESELECT rather than NOP
  // Weights of the legal choices.
  int unsigned w_col = 50;
  int unsigned w_act = 20;
  int unsigned w_pre = 12;
  int unsigned w_pre_closed = 2;
  int unsigned w_prea = 2;
  int unsigned w_ref = 2;
  int unsigned w_mrs = 2;
  int unsigned w_mrs_unknown = 200;  // weight of a mode write while the mode is UNKNOWN
  int unsigned write_share = 500;
  int unsigned mrs_other_share = 150;  // mode writes to a register other than 0
  // Illegal rows of the legality table and other bad input.
  int unsigned p_act_open = 0;
  int unsigned p_col_closed = 0;
  int unsigned p_col_overlap = 0;
  int unsigned p_ref_open = 0;
  int unsigned p_mrs_illegal = 0;
  int unsigned p_reserved = 0;
  int unsigned p_pre_live = 0;
  int unsigned p_prea_live = 0;
  int unsigned p_col_overflow = 0;  // column commands even when no slot is free
  int unsigned p_missing_beat = 0;
  int unsigned p_orphan = 0;
  int unsigned p_wrong_dir = 0;
  int unsigned p_dev_reset = 0;
  int unsigned p_mon_reset = 0;
  int unsigned p_cfg_change = 0;
  int unsigned p_cfg_glitch = 0;  // of configuration changes, one-cycle glitches
  int unsigned p_ready_low = 0;  // start a back-pressure stretch
  int unsigned ready_low_max = 12;  // longest back-pressure stretch, cycles
  int unsigned p_clear = 0;
  int unsigned p_mode_change = 0;  // legal mode write with new fields when idle
  int unsigned p_blind_col = 1000;  // with blind_ok: a column command while the mode is UNKNOWN
  // Mode the controller picks when it reprograms: 0 any, else fixed burst code.
  int unsigned fixed_bl = 0;

  function void set_illegal(int unsigned rate);
    p_act_open = rate;
    p_col_closed = rate;
    p_col_overlap = rate;
    p_ref_open = rate / 2;
    p_mrs_illegal = rate / 2;
    p_reserved = rate / 3;
    p_pre_live = rate;
    p_prea_live = rate / 2;
    p_col_overflow = rate / 2;
    p_missing_beat = rate;
    p_orphan = rate;
    p_wrong_dir = rate / 2;
  endfunction
endclass

// One column command: what the controller drove and, in the monitor's view,
// the slot, snapshot and outcome the specification gives it.
class dcm_stim_txn;
  int unsigned                seq;
  longint                     pin;  // pin cycle of the column command
  bit                         dir;  // 0 read, 1 write
  int                         bank;
  bit          [TB_COL_W-1:0] col;
  // Monitor view.
  bit                         dropped;
  bit          [         1:0] life;
  bit                         has_window;
  longint                     win_first;  // pin cycles of its window
  longint                     win_last;
  bit          [TB_ROW_W-1:0] row;
  bit          [         1:0] row_flag;
  bit          [         2:0] bl;
  bit          [         1:0] bflag;
  bit                         outcome;
  bit          [         3:0] reason;
  bit          [ TB_TS_W-1:0] issue_ts;
  bit          [ TB_TS_W-1:0] end_ts;
  longint                     finish_s1;  // S1 cycle it completed or was abandoned
  longint                     rpt_cycle;  // cycle its report shows on m_txn_*
  bit                         lost;  // cleared by a monitor reset before publication

  function string describe();
    return $sformatf(
        "#%0d pin %0d %s bank %0d col 0x%0h row 0x%0h/%0d burst %0d/%0d outcome %0d reason %0d ts %0d..%0d",
        seq,
        pin,
        dir ? "WR" : "RD",
        bank,
        col,
        row,
        row_flag,
        bl,
        bflag,
        outcome,
        reason,
        issue_ts,
        end_ts
    );
  endfunction
endclass

// The monitor's state as the specification derives it from the driven pins:
// bank table, mode and configuration path, slots, report register. It tells
// the controller what is legal and the tests what each report must be.
class dcm_stim_view;
  bit [1:0] bank_st[TB_BANKS];
  bit [TB_ROW_W-1:0] bank_row[TB_BANKS];
  bit [1:0] mode_res;
  bit [2:0] mode_bl;
  bit [3:0] mode_rl;
  bit [3:0] mode_wl;
  // Configuration path: two synchronizer flops, the filter, the applied word,
  // and the mask of the synchronizer's stale sample after a reset.
  stim_cfg_t cfg_sync1;
  stim_cfg_t cfg_sync2;
  stim_cfg_t cfg_prev;
  stim_cfg_t cfg_accepted;
  stim_cfg_t cfg_applied;
  bit cfg_stale;
  dcm_stim_txn slots[$];  // occupied slots, oldest first
  bit rpt_valid;
  bit [TB_TS_W-1:0] ts;
  bit in_reset;
  int unsigned seq;
  // Results of the last S1 cycle evaluated.
  dcm_stim_txn published[$];  // every report in load order
  dcm_stim_txn by_pin[longint];  // column commands by pin cycle
  int legality_log[$];
  int unsigned row_count[STIM_ROWS];
  bit cfg_applied_now;
  bit mode_changed_now;
  // S1 cycles so far in which a kept slot took the register while another
  // transaction finished in step 2 (that one is kept in turn).
  int unsigned kept_ahead_events;

  function new(stim_cfg_t cfg_pins);
    // The bench holds the monitor in reset from time 0, which resets all but
    // the synchronizer; that one holds the pins from the first edges on.
    cfg_sync1 = cfg_pins;
    cfg_sync2 = cfg_pins;
    cfg_prev = '0;
    cfg_accepted = '0;
    cfg_stale = 1;
    foreach (row_count[i]) row_count[i] = 0;
    seq = 0;
    kept_ahead_events = 0;
    clear_state();
  endfunction

  function void log_row(int row);
    legality_log.push_back(row);
    row_count[row]++;
  endfunction

  function void take_accepted();
    cfg_applied = cfg_accepted;
    if (cfg_accepted[11]) begin
      mode_res = STIM_RES_CONFIG;
      {mode_bl, mode_rl, mode_wl} = cfg_accepted[10:0];
    end else set_mode_unknown();
  endfunction

  function void set_mode_unknown();
    mode_res = STIM_RES_UNKNOWN;
    mode_bl  = 0;
    mode_rl  = 0;
    mode_wl  = 0;
  endfunction

  function void clear_state();
    foreach (bank_st[b]) begin
      bank_st[b]  = STIM_BS_UNKNOWN;
      bank_row[b] = 0;
    end
    foreach (slots[i]) slots[i].lost = 1;
    slots.delete();
    rpt_valid = 0;
    // The mode UNKNOWN and the applied word invalid; the pins come in through
    // the filter afterwards.
    set_mode_unknown();
    cfg_applied = '0;
  endfunction

  // The configuration path's registers at one edge, from the pins of the
  // cycle that ends there. A monitor reset at that edge resets the filter to
  // the invalid word, and the filter sees the invalid word in the cycle after
  // it instead of the synchronizer's stale sample.
  function void clock_cfg(stim_cfg_t pins_word, bit rst_n_at_edge);
    stim_cfg_t word;
    if (!rst_n_at_edge) begin
      cfg_prev = '0;
      cfg_accepted = '0;
      cfg_stale = 1;
    end else begin
      word = cfg_stale ? '0 : stim_cfg_norm(cfg_sync2);
      if (word == cfg_prev) cfg_accepted = word;
      cfg_prev  = word;
      cfg_stale = 0;
    end
    cfg_sync2 = cfg_sync1;
    cfg_sync1 = pins_word;
  endfunction

  function bit any_open();
    foreach (bank_st[b]) if (bank_st[b] == STIM_BS_OPEN) return 1;
    return 0;
  endfunction

  function int live_count();
    int n = 0;
    foreach (slots[i]) if (slots[i].life == STIM_LIFE_LIVE) n++;
    return n;
  endfunction

  function bit bank_live(int bank);
    foreach (slots[i]) if (slots[i].life == STIM_LIFE_LIVE && slots[i].bank == bank) return 1;
    return 0;
  endfunction

  // Live slots still live after the strobes of pin cycle `pin` (a window
  // whose last cycle is `pin` completes first).
  function int live_after(longint pin);
    int n = 0;
    foreach (slots[i]) if (slots[i].life == STIM_LIFE_LIVE && slots[i].win_last > pin) n++;
    return n;
  endfunction

  function bit bank_live_after(int bank, longint pin);
    foreach (slots[i])
    if (slots[i].life == STIM_LIFE_LIVE && slots[i].bank == bank && slots[i].win_last > pin)
      return 1;
    return 0;
  endfunction

  function int free_slots();
    return TB_PEND_DEPTH - slots.size();
  endfunction

  // A slot that finished in step 2 and still waits for the report register:
  // DONE, or abandoned DATA_INCOMPLETE by a missed beat. At the start of an
  // S1 cycle such a slot is a kept one.
  static function bit is_kept(dcm_stim_txn txn);
    return txn.life == STIM_LIFE_DONE ||
        (txn.life == STIM_LIFE_ABANDONED && txn.reason == STIM_R_DATA_INCOMPLETE);
  endfunction

  // Kept slots at the start of the next S1 cycle.
  function int kept_count();
    int n = 0;
    foreach (slots[i]) if (is_kept(slots[i])) n++;
    return n;
  endfunction

  function bit pending_cfg();
    return cfg_accepted != cfg_applied;
  endfunction

  // Would a window [first, last] (pin cycles) overlap a live window?
  function bit overlaps_live(longint first, longint last);
    foreach (slots[i])
    if (slots[i].life == STIM_LIFE_LIVE && slots[i].has_window &&
        slots[i].win_first <= last && first <= slots[i].win_last)
      return 1;
    return 0;
  endfunction

  function void finish(dcm_stim_txn txn, bit [3:0] reason, longint s1);
    txn.life = reason == STIM_R_NONE ? STIM_LIFE_DONE : STIM_LIFE_ABANDONED;
    txn.outcome = reason != STIM_R_NONE;
    txn.reason = reason;
    txn.end_ts = ts;
    txn.finish_s1 = s1;
  endfunction

  function void abandon_live(bit [TB_BANKS-1:0] banks, bit [3:0] reason, longint s1);
    foreach (slots[i])
    if (slots[i].life == STIM_LIFE_LIVE && banks[slots[i].bank]) finish(slots[i], reason, s1);
  endfunction

  static function int decode(stim_pins_t pins);
    if (!pins.reset_n || pins.cs_n) return STIM_K_DESELECT;
    case ({
      pins.ras_n, pins.cas_n, pins.we_n
    })
      3'b111:  return STIM_K_NOP;
      3'b011:  return STIM_K_ACTIVATE;
      3'b101:  return STIM_K_READ;
      3'b100:  return STIM_K_WRITE;
      3'b010:  return pins.addr[10] ? STIM_K_PRECHARGE_ALL : STIM_K_PRECHARGE;
      3'b001:  return STIM_K_REFRESH;
      3'b000:  return STIM_K_MODE_WRITE;
      default: return STIM_K_RESERVED;
    endcase
  endfunction

  // One S1 cycle: pins of pin cycle s1-1, rst_n and m_txn_ready as sampled at
  // the edge that ends S1 cycle s1. Leaves the state as it is during s1+1.
  function void eval_s1(longint s1, stim_pins_t pins, bit rst_n_now, bit ready_now);
    dcm_stim_txn finishing;
    int          free_at_start;
    int          kind;
    bit          mrs_legal_mr0;
    bit          mrs_illegal;
    longint      pin;
    cfg_applied_now = 0;
    mode_changed_now = 0;
    pin = s1 - 1;
    finishing = null;
    mrs_legal_mr0 = 0;
    mrs_illegal = 0;
    if (!rst_n_now) begin
      clear_state();
      ts = 0;
      in_reset = 1;
      return;
    end
    in_reset = 0;
    free_at_start = free_slots();
    if (!pins.reset_n) begin
      // Step 1: the observed device reset.
      abandon_live('1, STIM_R_DEVICE_RESET, s1);
      foreach (bank_st[b]) bank_st[b] = STIM_BS_CLOSED;
      take_accepted();
      mode_changed_now = 1;
      log_row(STIM_ROW_DEVICE_RESET);
    end else begin
      // Step 2: this cycle's strobes against the active window; the one it
      // ends, by its last beat or a missed beat, has first claim on the
      // report register.
      foreach (slots[i]) begin
        dcm_stim_txn txn;
        txn = slots[i];
        if (txn.life == STIM_LIFE_LIVE && txn.has_window && txn.win_first <= pin &&
            pin <= txn.win_last) begin
          bit strobe;
          strobe = txn.dir ? pins.wr : pins.rd;
          if (!strobe) begin
            finish(txn, STIM_R_DATA_INCOMPLETE, s1);
            finishing = txn;
          end else if (pin == txn.win_last) begin
            finish(txn, STIM_R_NONE, s1);
            finishing = txn;
          end
        end
      end
      // Step 3: the command.
      kind = decode(pins);
      case (kind)
        STIM_K_DESELECT: log_row(STIM_ROW_DESELECT);
        STIM_K_NOP: log_row(STIM_ROW_NOP);
        STIM_K_ACTIVATE: begin
          int b = int'(pins.ba);
          if (bank_st[b] == STIM_BS_OPEN) begin
            bit [TB_BANKS-1:0] mask = '0;
            mask[b] = 1;
            abandon_live(mask, STIM_R_ILLEGAL_CMD, s1);
            bank_st[b]  = STIM_BS_UNKNOWN;
            bank_row[b] = 0;
            log_row(STIM_ROW_ACT_OPEN);
          end else begin
            log_row(bank_st[b] == STIM_BS_CLOSED ? STIM_ROW_ACT_CLOSED : STIM_ROW_ACT_UNKNOWN);
            bank_st[b]  = STIM_BS_OPEN;
            bank_row[b] = pins.addr;
          end
        end
        STIM_K_READ, STIM_K_WRITE: column(s1, pins, kind == STIM_K_WRITE, free_at_start);
        STIM_K_PRECHARGE: begin
          bit [TB_BANKS-1:0] mask = '0;
          int b = int'(pins.ba);
          mask[b] = 1;
          log_row(bank_live(b) ? STIM_ROW_PRE_LIVE : STIM_ROW_PRE);
          abandon_live(mask, STIM_R_PRECHARGE, s1);
          bank_st[b] = STIM_BS_CLOSED;
        end
        STIM_K_PRECHARGE_ALL: begin
          log_row(live_count() > 0 ? STIM_ROW_PREA_LIVE : STIM_ROW_PREA);
          abandon_live('1, STIM_R_PRECHARGE_ALL, s1);
          foreach (bank_st[b]) bank_st[b] = STIM_BS_CLOSED;
        end
        STIM_K_REFRESH: begin
          bit [TB_BANKS-1:0] mask = '0;
          foreach (bank_st[b]) mask[b] = bank_st[b] == STIM_BS_OPEN;
          if (mask != 0) begin
            abandon_live(mask, STIM_R_ILLEGAL_CMD, s1);
            foreach (bank_st[b])
            if (mask[b]) begin
              bank_st[b]  = STIM_BS_UNKNOWN;
              bank_row[b] = 0;
            end
            log_row(STIM_ROW_REF_OPEN);
          end else log_row(STIM_ROW_REF_LEGAL);
        end
        STIM_K_MODE_WRITE: begin
          bit mr0 = pins.ba == 0;
          bit reserved = mr0 && !stim_fields_legal(pins.addr[2:0], pins.addr[6:3], pins.addr[10:7]);
          if (any_open()) begin
            mrs_illegal = 1;
            log_row(STIM_ROW_MRS_OPEN);
          end else if (live_count() > 0) begin
            mrs_illegal = 1;
            log_row(STIM_ROW_MRS_LIVE);
          end else if (reserved) begin
            mrs_illegal = 1;
            log_row(STIM_ROW_MRS_RESERVED);
          end else if (mr0) begin
            mrs_legal_mr0 = 1;
            log_row(STIM_ROW_MRS_MR0);
          end else log_row(STIM_ROW_MRS_OTHER);
          if (mrs_illegal) abandon_live('1, STIM_R_ILLEGAL_CMD, s1);
        end
        default: begin
          abandon_live('1, STIM_R_ILLEGAL_CMD, s1);
          foreach (bank_st[b]) begin
            bank_st[b]  = STIM_BS_UNKNOWN;
            bank_row[b] = 0;
          end
          log_row(STIM_ROW_RESERVED);
        end
      endcase
      // Mode update, then step 4: a pending configuration request.
      if (mrs_legal_mr0) begin
        mode_res = STIM_RES_KNOWN;
        mode_bl = pins.addr[2:0];
        mode_rl = pins.addr[6:3];
        mode_wl = pins.addr[10:7];
        cfg_applied = cfg_accepted;
        mode_changed_now = 1;
      end else begin
        if (mrs_illegal) begin
          set_mode_unknown();
          mode_changed_now = 1;
        end
        if (pending_cfg() && live_count() == 0) begin
          cfg_applied = cfg_accepted;
          cfg_applied_now = 1;
          mode_changed_now = 1;
          if (cfg_accepted[11]) begin
            mode_res = STIM_RES_CONFIG;
            {mode_bl, mode_rl, mode_wl} = cfg_accepted[10:0];
          end else if (mode_res == STIM_RES_CONFIG) set_mode_unknown();
        end
      end
    end
    // The report register, when it can load: the oldest kept slot, else the
    // transaction finishing in this cycle's step 2, else the oldest slot
    // finished before this cycle (abandoned by a command or a device reset).
    // Slots are held oldest column command first. A transaction finishing in
    // step 2 and not loaded now is kept.
    if (!rpt_valid || ready_now) begin
      dcm_stim_txn chosen;
      chosen = null;
      foreach (slots[i])
      if (slots[i].finish_s1 < s1 && is_kept(slots[i])) begin
        chosen = slots[i];
        break;
      end
      if (chosen != null && finishing != null) kept_ahead_events++;
      if (chosen == null) chosen = finishing;
      if (chosen == null)
        foreach (slots[i])
        if (slots[i].life != STIM_LIFE_LIVE && slots[i].finish_s1 < s1) begin
          chosen = slots[i];
          break;
        end
      rpt_valid = chosen != null;
      if (chosen != null) begin
        chosen.rpt_cycle = s1 + 1;
        published.push_back(chosen);
        foreach (slots[i])
        if (slots[i] == chosen) begin
          slots.delete(i);
          break;
        end
      end
    end
    ts = ts + 1'b1;
  endfunction

  // Step 3 for a READ or WRITE, classified in the specification's order.
  function void column(longint s1, stim_pins_t pins, bit dir, int free_at_start);
    dcm_stim_txn txn;
    longint      lat;
    longint      dcyc;
    txn = new();
    txn.seq = seq++;
    txn.pin = s1 - 1;
    txn.dir = dir;
    txn.bank = int'(pins.ba);
    txn.col = pins.addr[TB_COL_W-1:0];
    txn.life = STIM_LIFE_LIVE;
    txn.has_window = 0;
    txn.rpt_cycle = -1;
    txn.lost = 0;
    txn.issue_ts = ts;
    txn.end_ts = 0;
    txn.finish_s1 = -1;
    txn.outcome = 0;
    txn.reason = STIM_R_NONE;
    by_pin[txn.pin] = txn;
    if (bank_st[txn.bank] == STIM_BS_OPEN) begin
      txn.row = bank_row[txn.bank];
      txn.row_flag = STIM_RES_KNOWN;
    end else begin
      txn.row = 0;
      txn.row_flag = STIM_RES_UNKNOWN;
    end
    txn.bl = mode_bl;
    txn.bflag = mode_res;
    log_row(
        bank_st[txn.bank] == STIM_BS_OPEN ? STIM_ROW_COL_OPEN :
            bank_st[txn.bank] == STIM_BS_CLOSED ? STIM_ROW_COL_CLOSED : STIM_ROW_COL_UNKNOWN);
    lat  = dir ? longint'(mode_wl) : longint'(mode_rl);
    dcyc = mode_res == STIM_RES_UNKNOWN ? 0 : longint'(stim_cycles_of(mode_bl));
    if (free_at_start == 0) begin
      txn.dropped = 1;
      txn.life = STIM_LIFE_FREE;
      log_row(STIM_ROW_COL_OVERFLOW);
      return;
    end
    txn.dropped = 0;
    slots.push_back(txn);
    if (bank_st[txn.bank] == STIM_BS_CLOSED) finish(txn, STIM_R_CLOSED_BANK, s1);
    else if (mode_res == STIM_RES_UNKNOWN) begin
      finish(txn, STIM_R_UNFRAMED, s1);
      log_row(STIM_ROW_COL_UNFRAMED);
    end else if (overlaps_live(txn.pin + lat, txn.pin + lat + dcyc - 1)) begin
      finish(txn, STIM_R_DATA_CONFLICT, s1);
      log_row(STIM_ROW_COL_CONFLICT);
    end else begin
      txn.has_window = 1;
      txn.win_first  = txn.pin + lat;
      txn.win_last   = txn.pin + lat + dcyc - 1;
      log_row(STIM_ROW_COL_LIVE);
    end
  endfunction
endclass

// Puts one pin word on the bus per cycle, through the interface's clocking
// block (#1 after the edge), and counts the pin cycles.
class dcm_pin_driver;
  dcm_vif_t   vif;
  longint     cycle;  // the pin cycle last driven: the one after edge number `cycle`
  stim_pins_t cycle1;  // the word of pin cycle 1

  function new(dcm_vif_t vif_h);
    vif   = vif_h;
    cycle = 0;
  endfunction

  // Defined pins from time 0, so the first edge samples the idle word of pin
  // cycle 0; the word of pin cycle 1 goes into the clocking block, which
  // applies it at the first edge, so that later drives are measured against
  // what the pins hold.
  function void init(stim_pins_t pins, stim_pins_t cycle1_pins);
    assign_now(pins);
    cycle1 = cycle1_pins;
    put(cycle1_pins);
  endfunction

  function void assign_now(stim_pins_t pins);
    vif.rst_n = pins.rst_n;
    vif.s_ddr_reset_n = pins.reset_n;
    vif.s_ddr_cs_n = pins.cs_n;
    vif.s_ddr_ras_n = pins.ras_n;
    vif.s_ddr_cas_n = pins.cas_n;
    vif.s_ddr_we_n = pins.we_n;
    vif.s_ddr_ba = pins.ba;
    vif.s_ddr_addr = pins.addr;
    vif.s_ddr_wrdata_en = pins.wr;
    vif.s_ddr_rddata_valid = pins.rd;
    {vif.cfg_valid, vif.cfg_burst_len, vif.cfg_read_lat, vif.cfg_write_lat} = pins.cfg;
    vif.clear_sticky = pins.clear;
    vif.m_txn_ready = pins.ready;
  endfunction

  function void put(stim_pins_t pins);
    vif.drv_cb.rst_n <= pins.rst_n;
    vif.drv_cb.s_ddr_reset_n <= pins.reset_n;
    vif.drv_cb.s_ddr_cs_n <= pins.cs_n;
    vif.drv_cb.s_ddr_ras_n <= pins.ras_n;
    vif.drv_cb.s_ddr_cas_n <= pins.cas_n;
    vif.drv_cb.s_ddr_we_n <= pins.we_n;
    vif.drv_cb.s_ddr_ba <= pins.ba;
    vif.drv_cb.s_ddr_addr <= pins.addr;
    vif.drv_cb.s_ddr_wrdata_en <= pins.wr;
    vif.drv_cb.s_ddr_rddata_valid <= pins.rd;
    vif.drv_cb.cfg_valid <= pins.cfg[11];
    vif.drv_cb.cfg_burst_len <= pins.cfg[10:8];
    vif.drv_cb.cfg_read_lat <= pins.cfg[7:4];
    vif.drv_cb.cfg_write_lat <= pins.cfg[3:0];
    vif.drv_cb.clear_sticky <= pins.clear;
    vif.drv_cb.m_txn_ready <= pins.ready;
  endfunction

  // Pin cycle 1 carries the second word of init(). It is also assigned
  // directly, as the clocking block does: Verilator 5.052 drops a clocking
  // drive equal to the clocking variable's power-up value, so a word that
  // differs from the one assigned at time 0 may not reach the pins.
  task prime();
    @(vif.drv_cb);
    cycle++;
    #1 assign_now(cycle1);
  endtask

  task drive(stim_pins_t pins);
    @(vif.drv_cb);
    cycle++;
    put(pins);
  endtask
endclass

// The controller model. It keeps the device's true bank state and mode, the
// data bus schedule of every column command it issued, and the monitor view;
// each cycle it evaluates the previous pin word in the view, chooses this
// cycle's command (directed, or at random under the knobs) and drives it.
class dcm_ctrl_stim;
  dcm_pin_driver drv;
  dcm_stim_view view;
  dcm_stim_knobs knobs;
  stim_pins_t cur;  // the word being prepared for pin cycle k
  stim_pins_t last;  // the word driven in pin cycle k-1
  longint k;
  // The device as the controller knows it.
  bit ctrl_open[TB_BANKS];
  bit [TB_ROW_W-1:0] ctrl_row[TB_BANKS];
  longint bank_data_end[TB_BANKS];  // last data pin cycle on the bank
  bit [2:0] ctrl_bl;
  bit [3:0] ctrl_rl;
  bit [3:0] ctrl_wl;
  bit follow_cfg;  // adopt a valid configuration word once applied
  bit blind_ok;  // issue column commands the monitor cannot frame
  // Data bus schedule: strobe cycles owed, by pin cycle.
  int wr_bus[longint];
  int rd_bus[longint];
  longint bus_busy_until;
  // Per-cycle strobe overrides of the directed tests: -1 none, 0 low, 1 high.
  int force_wr;
  int force_rd;
  // Random-mode state.
  int dev_reset_left;
  int mon_reset_left;
  int ready_low_left;
  int glitch_left;
  stim_cfg_t glitch_restore;
  longint last_cfg_change;
  longint cfg_pending_since;
  bit [TB_COL_W-1:0] next_col;
  longint last_col_pin;  // pin cycle of the last column command
  longint last_col_first;  // its data window on the pins, as driven
  longint last_col_last;
  // Measurement of the command rate over a span the test opens and closes.
  bit measuring;
  longint meas_cycles;
  longint meas_cmds;
  int unsigned n_cmds[10];
  int unsigned n_col_issued;
  int unsigned n_strobes_dropped;
  int unsigned n_strobes_extra;
  int unsigned n_strobes_swapped;
  int unsigned n_dev_resets;
  int unsigned n_mon_resets;
  int unsigned n_cfg_changes;

  // With one_edge_reset the monitor reset is sampled at the first edge only:
  // pin cycle 1 already carries rst_n high, so the monitor leaves reset with
  // every unreset flop at its power-up value.
  function new(dcm_vif_t vif_h, stim_cfg_t cfg_pins, bit one_edge_reset = 0);
    drv = new(vif_h);
    knobs = new();
    cur = '0;
    cur.rst_n = 0;
    cur.reset_n = 1;
    cur.cs_n = 1;
    cur.ras_n = 1;
    cur.cas_n = 1;
    cur.we_n = 1;
    cur.cfg = cfg_pins;
    cur.ready = 1;
    last = cur;
    if (one_edge_reset) cur.rst_n = 1;
    drv.init(last, cur);
    view = new(cfg_pins);
    foreach (ctrl_open[b]) begin
      ctrl_open[b] = 0;
      ctrl_row[b] = 0;
      bank_data_end[b] = -1;
    end
    {ctrl_bl, ctrl_rl, ctrl_wl} = cfg_pins[10:0];
    if (!stim_fields_legal(ctrl_bl, ctrl_rl, ctrl_wl))
      {ctrl_bl, ctrl_rl, ctrl_wl} = {3'd1, 4'd4, 4'd3};
    follow_cfg = 1;
    blind_ok = 0;
    bus_busy_until = -1;
    force_wr = -1;
    force_rd = -1;
    dev_reset_left = 0;
    mon_reset_left = 0;
    ready_low_left = 0;
    glitch_left = 0;
    last_cfg_change = 0;
    cfg_pending_since = -1;
    next_col = 0;
    last_col_pin = -1;
    measuring = 0;
    meas_cycles = 0;
    meas_cmds = 0;
    foreach (n_cmds[i]) n_cmds[i] = 0;
    n_col_issued = 0;
    n_strobes_dropped = 0;
    n_strobes_extra = 0;
    n_strobes_swapped = 0;
    n_dev_resets = 0;
    n_mon_resets = 0;
    n_cfg_changes = 0;
    k = 0;
  endfunction

  // Pin cycle 0, the word of init(), is sampled at the first edge; the view
  // takes that edge and the S1 cycle after it before pin cycle 1 goes out.
  task prime();
    view.clock_cfg(last.cfg, last.rst_n);
    view.eval_s1(1, last, cur.rst_n, cur.ready);
    drv.prime();
    last = cur;
  endtask

  // ------------------------------------------------------------ randomness

  static function int unsigned rnd(int unsigned n);
    if (n <= 1) return 0;
    return $urandom_range(n - 1, 0);
  endfunction

  static function bit chance(int unsigned per_mille);
    if (per_mille == 0) return 0;
    return $urandom_range(999, 0) < per_mille;
  endfunction

  function stim_cfg_t random_mode_word();
    bit [2:0] bl;
    bit [3:0] rl;
    bit [3:0] wl;
    bl = knobs.fixed_bl != 0 ? 3'(knobs.fixed_bl) : 3'(1 + rnd(4));
    rl = 4'(2 + rnd(14));
    wl = 4'(1 + rnd(15));
    return stim_cfg(1, bl, rl, wl);
  endfunction

  // ------------------------------------------------------------ the cycle

  // Opens pin cycle k: the view evaluates the word driven in k-1 (its S1
  // cycle is k), so what the view holds now is what the command of pin
  // cycle k will meet.
  function void begin_cycle();
    k = drv.cycle + 1;
    view.clock_cfg(last.cfg, last.rst_n);
    view.eval_s1(k, last, cur.rst_n, cur.ready);
    // Software that reprograms the controller also sets the configuration
    // pins; the controller takes the new timing when the monitor does.
    if (follow_cfg && !view.in_reset && view.mode_changed_now && view.mode_res == STIM_RES_CONFIG)
      {ctrl_bl, ctrl_rl, ctrl_wl} = {view.mode_bl, view.mode_rl, view.mode_wl};
    if (view.pending_cfg()) begin
      if (cfg_pending_since < 0) cfg_pending_since = k;
    end else cfg_pending_since = -1;
    put_idle(0);
  endfunction

  // Drives pin cycle k with its command and the data strobes owed.
  task end_cycle();
    bit wr;
    bit rd;
    wr = wr_bus.exists(k);
    rd = rd_bus.exists(k);
    if (force_wr >= 0) wr = force_wr[0];
    if (force_rd >= 0) rd = force_rd[0];
    force_wr = -1;
    force_rd = -1;
    cur.wr   = wr;
    cur.rd   = rd;
    if (measuring && cur.rst_n && cur.reset_n) begin
      int kind = dcm_stim_view::decode(cur);
      meas_cycles++;
      if (kind != STIM_K_DESELECT && kind != STIM_K_NOP) meas_cmds++;
    end
    n_cmds[dcm_stim_view::decode(cur)]++;
    drv.drive(cur);
    last = cur;
    cur.clear = 0;
    if (wr_bus.exists(k)) wr_bus.delete(k);
    if (rd_bus.exists(k)) rd_bus.delete(k);
  endtask

  // ------------------------------------------------------------ commands

  function void set_cmd(bit ras_n, bit cas_n, bit we_n);
    cur.cs_n  = 0;
    cur.ras_n = ras_n;
    cur.cas_n = cas_n;
    cur.we_n  = we_n;
  endfunction

  // NOP or DESELECT, with the don't-care pins random.
  function void put_idle(bit random_kind);
    cur.ba   = TB_BA_W'($urandom);
    cur.addr = TB_ROW_W'($urandom);
    if (random_kind && chance(knobs.deselect_share)) begin
      cur.cs_n  = 1;
      cur.ras_n = 1'($urandom);
      cur.cas_n = 1'($urandom);
      cur.we_n  = 1'($urandom);
    end else set_cmd(1, 1, 1);
  endfunction

  function void put_deselect();
    put_idle(0);
    cur.cs_n  = 1;
    cur.ras_n = 1'($urandom);
    cur.cas_n = 1'($urandom);
    cur.we_n  = 1'($urandom);
  endfunction

  function void put_act(int bank, bit [TB_ROW_W-1:0] row);
    set_cmd(0, 1, 1);
    cur.ba = TB_BA_W'(bank);
    cur.addr = row;
    ctrl_open[bank] = 1;
    ctrl_row[bank] = row;
  endfunction

  // A READ or WRITE with its data phase scheduled at the controller's mode.
  function void put_col(bit dir, int bank, bit [TB_COL_W-1:0] col, bit with_data = 1);
    longint lat;
    longint dcyc;
    set_cmd(1, 0, !dir);
    cur.ba = TB_BA_W'(bank);
    cur.addr = TB_ROW_W'($urandom);
    cur.addr[TB_COL_W-1:0] = col;
    n_col_issued++;
    lat = dir ? longint'(ctrl_wl) : longint'(ctrl_rl);
    dcyc = longint'(stim_cycles_of(ctrl_bl));
    last_col_pin = k;
    last_col_first = k + lat;
    last_col_last = k + lat + dcyc - 1;
    if (!with_data) return;
    for (longint i = 0; i < dcyc; i++) begin
      longint at = k + lat + i;
      if (dir) wr_bus[at] = 1;
      else rd_bus[at] = 1;
    end
    if (k + lat + dcyc - 1 > bank_data_end[bank]) bank_data_end[bank] = k + lat + dcyc - 1;
    if (k + lat + dcyc - 1 > bus_busy_until) bus_busy_until = k + lat + dcyc - 1;
  endfunction

  function void put_pre(int bank);
    set_cmd(0, 1, 0);
    cur.ba = TB_BA_W'(bank);
    cur.addr[10] = 0;
    ctrl_open[bank] = 0;
  endfunction

  function void put_prea();
    set_cmd(0, 1, 0);
    cur.addr[10] = 1;
    foreach (ctrl_open[b]) ctrl_open[b] = 0;
  endfunction

  function void put_ref();
    set_cmd(0, 0, 1);
  endfunction

  // A mode write; a register-0 write with legal fields reprograms the
  // controller's own data timing.
  function void put_mrs(int reg_sel, bit [2:0] bl, bit [3:0] rl, bit [3:0] wl);
    set_cmd(0, 0, 0);
    cur.ba = TB_BA_W'(reg_sel);
    cur.addr[2:0] = bl;
    cur.addr[6:3] = rl;
    cur.addr[10:7] = wl;
    if (reg_sel == 0 && stim_fields_legal(bl, rl, wl)) {ctrl_bl, ctrl_rl, ctrl_wl} = {bl, rl, wl};
  endfunction

  function void put_reserved();
    set_cmd(1, 1, 0);
  endfunction

  // ------------------------------------------------------------ legality

  function int ctrl_lat(bit dir);
    return dir ? int'(ctrl_wl) : int'(ctrl_rl);
  endfunction

  // No strobe of either direction owed in [first, last].
  function bit bus_free(longint first, longint last_c);
    if (first > bus_busy_until) return 1;
    for (longint c = first; c <= last_c; c++) if (wr_bus.exists(c) || rd_bus.exists(c)) return 0;
    return 1;
  endfunction

  // The controller's mode is the one the monitor frames with.
  function bit mode_agrees();
    return view.mode_res != STIM_RES_UNKNOWN && view.mode_bl == ctrl_bl &&
        view.mode_rl == ctrl_rl && view.mode_wl == ctrl_wl;
  endfunction

  // A column command in this cycle would be a legal, framed, live one.
  function bit col_ok(bit dir, int bank);
    longint first;
    longint last_c;
    if (!ctrl_open[bank] || view.bank_st[bank] == STIM_BS_CLOSED) return 0;
    if (view.free_slots() == 0) return 0;
    // With the monitor's mode UNKNOWN the command is published UNFRAMED.
    if (!mode_agrees() && !(blind_ok && view.mode_res == STIM_RES_UNKNOWN)) return 0;
    first  = k + longint'(ctrl_lat(dir));
    last_c = first + longint'(stim_cycles_of(ctrl_bl)) - 1;
    return bus_free(first, last_c) && !view.overlaps_live(first, last_c);
  endfunction

  // Nothing owed on this bank's data bus after this cycle.
  function bit bank_quiet(int bank);
    return bank_data_end[bank] <= k && !view.bank_live_after(bank, k);
  endfunction

  function bit all_closed();
    foreach (ctrl_open[b]) if (ctrl_open[b]) return 0;
    return 1;
  endfunction

  // A legal mode write now: no bank open, nothing live after this cycle's
  // strobes, and no data owed.
  function bit mrs_ok();
    return all_closed() && !view.any_open() && view.live_after(k) == 0 && bus_busy_until <= k;
  endfunction

  // ------------------------------------------------------------ directed API

  task idle(int cycles = 1);
    repeat (cycles) begin
      begin_cycle();
      end_cycle();
    end
  endtask

  task act(int bank, bit [TB_ROW_W-1:0] row);
    begin_cycle();
    put_act(bank, row);
    end_cycle();
  endtask

  task col(bit dir, int bank, bit [TB_COL_W-1:0] col_addr, bit with_data = 1);
    begin_cycle();
    put_col(dir, bank, col_addr, with_data);
    end_cycle();
  endtask

  // Waits, with NOPs, until the column command is legal, then issues it.
  task col_when_free(bit dir, int bank, bit [TB_COL_W-1:0] col_addr, int limit = 200);
    for (int i = 0; i < limit; i++) begin
      begin_cycle();
      if (col_ok(dir, bank)) begin
        put_col(dir, bank, col_addr);
        end_cycle();
        return;
      end
      end_cycle();
    end
    $display("[%0d] dcm_ctrl_stim: column command to bank %0d never became legal", k, bank);
  endtask

  task pre(int bank);
    begin_cycle();
    put_pre(bank);
    end_cycle();
  endtask

  task prea();
    begin_cycle();
    put_prea();
    end_cycle();
  endtask

  task refresh();
    begin_cycle();
    put_ref();
    end_cycle();
  endtask

  task mrs(int reg_sel, bit [2:0] bl, bit [3:0] rl, bit [3:0] wl);
    begin_cycle();
    put_mrs(reg_sel, bl, rl, wl);
    end_cycle();
  endtask

  task reserved();
    begin_cycle();
    put_reserved();
    end_cycle();
  endtask

  // Until every owed strobe is driven, nothing is live or waiting in the
  // view and the report register is empty; then `extra` more cycles.
  task drain(int extra = 4, int limit = 2000);
    int n = 0;
    while ((bus_busy_until >= k + 1 || view.slots.size() != 0 || view.rpt_valid) && n < limit) begin
      idle(1);
      n++;
    end
    idle(extra);
  endtask

  // Precharge-all, then program the mode, once the bus is quiet: the
  // controller's way back to a state the monitor fully knows.
  task resync(bit [2:0] bl, bit [3:0] rl, bit [3:0] wl);
    drain(2);
    prea();
    idle(1);
    mrs(0, bl, rl, wl);
    idle(3);
  endtask

  // Monitor reset held for `cycles` (at least one), the bus idle meanwhile.
  task monitor_reset(int cycles = 10);
    cur.rst_n = 0;
    idle(cycles < 1 ? 1 : cycles);
    cur.rst_n = 1;
  endtask

  function void set_cfg(stim_cfg_t word);
    cur.cfg = word;
    last_cfg_change = k + 1;
    n_cfg_changes++;
  endfunction

  function void set_ready(bit ready);
    cur.ready = ready;
  endfunction

  function void set_rst_n(bit rst_n);
    cur.rst_n = rst_n;
    if (!rst_n) n_mon_resets++;
  endfunction

  function void set_dev_reset(bit active);
    cur.reset_n = !active;
    if (active) begin
      foreach (ctrl_open[b]) ctrl_open[b] = 0;
      n_dev_resets++;
    end
  endfunction

  function void pulse_clear();
    cur.clear = 1;
  endfunction

  // Forgets the data owed: a device reset ends the bursts in flight.
  function void cancel_data();
    wr_bus.delete();
    rd_bus.delete();
    bus_busy_until = k;
    foreach (bank_data_end[b]) if (bank_data_end[b] > k) bank_data_end[b] = k;
  endfunction

  function void start_measure();
    measuring   = 1;
    meas_cycles = 0;
    meas_cmds   = 0;
  endfunction

  function void stop_measure();
    measuring = 0;
  endfunction

  function bit [TB_COL_W-1:0] tag();
    next_col = next_col + 1'b1;
    return next_col;
  endfunction

  // ------------------------------------------------------------ random mode

  task run_random(int cycles);
    repeat (cycles) step_random();
  endtask

  // Control pins first (they act on this cycle's S1 evaluation), then the
  // view, then the command and the strobes.
  task step_random();
    random_controls();
    begin_cycle();
    choose_command();
    random_strobes();
    end_cycle();
  endtask

  function void random_controls();
    // Monitor reset in operation, the long form: 8 to 15 cycles, the
    // configuration pins steady from 8 cycles before it to its end.
    if (mon_reset_left > 0) begin
      mon_reset_left--;
      if (mon_reset_left == 0) cur.rst_n = 1;
    end else if (chance(knobs.p_mon_reset) && glitch_left == 0) begin
      set_rst_n(0);
      // Counted from the last change of the configuration pins.
      mon_reset_left = 8 + int'(rnd(8));
      if (k - last_cfg_change < 8) mon_reset_left += int'(8 - (k - last_cfg_change));
    end
    // Observed device reset, 1 to 8 cycles.
    if (dev_reset_left > 0) begin
      dev_reset_left--;
      if (dev_reset_left == 0) cur.reset_n = 1;
    end else if (chance(knobs.p_dev_reset)) begin
      set_dev_reset(1);
      dev_reset_left = 1 + int'(rnd(8));
      if (chance(500)) cancel_data();
    end
    // Back-pressure stretches.
    if (ready_low_left > 0) begin
      ready_low_left--;
      if (ready_low_left == 0) cur.ready = 1;
    end else if (chance(knobs.p_ready_low)) begin
      cur.ready = 0;
      ready_low_left = 1 + int'(rnd(knobs.ready_low_max));
    end
    // Configuration pins, at any moment except during a monitor reset.
    if (glitch_left > 0) begin
      glitch_left--;
      if (glitch_left == 0) cur.cfg = glitch_restore;
    end else if (mon_reset_left == 0 && cur.rst_n && chance(knobs.p_cfg_change)) begin
      stim_cfg_t   word;
      int unsigned pick = rnd(100);
      word = random_mode_word();
      if (pick < 12) word[11] = 0;
      else if (pick < 24) word[10:8] = 3'(5 + rnd(3));
      if (chance(knobs.p_cfg_glitch)) begin
        glitch_restore = cur.cfg;
        glitch_left = 1;
      end
      set_cfg(word);
    end
    if (chance(knobs.p_clear)) cur.clear = 1;
  endfunction

  function int pick_bank_where_open(bit want_open);
    int cands[$];
    foreach (ctrl_open[b]) if (ctrl_open[b] == want_open) cands.push_back(b);
    if (cands.size() == 0) return -1;
    return cands[rnd(cands.size())];
  endfunction

  function int pick_bank_live();
    int cands[$];
    foreach (view.slots[i])
    if (view.slots[i].life == STIM_LIFE_LIVE) cands.push_back(view.slots[i].bank);
    if (cands.size() == 0) return -1;
    return cands[rnd(cands.size())];
  endfunction

  // Bad input first, each under its own rate; otherwise a weighted choice
  // among the commands legal now.
  function void choose_command();
    int          b;
    int unsigned total;
    int unsigned pick;
    int unsigned w        [7];
    int          col_dir;
    int          col_bank;
    int          pre_bank;
    int          choice;
    // The stream goes on during a monitor reset; during a device reset the
    // controller waits.
    if (!cur.reset_n) begin
      put_idle(1);
      return;
    end
    if (!chance(knobs.cmd_rate)) begin
      put_idle(1);
      return;
    end
    if (chance(knobs.p_reserved)) begin
      put_reserved();
      return;
    end
    if (chance(knobs.p_act_open)) begin
      b = pick_bank_where_open(1);
      if (b >= 0) begin
        put_act(b, TB_ROW_W'($urandom));
        return;
      end
    end
    if (chance(knobs.p_col_closed)) begin
      b = pick_bank_where_open(0);
      if (b >= 0) begin
        put_col(1'(rnd(2)), b, tag());
        return;
      end
    end
    if (chance(knobs.p_col_overlap) && view.live_count() > 0) begin
      bit dir = 1'(rnd(2));
      longint first = k + longint'(ctrl_lat(dir));
      b = pick_bank_where_open(1);
      if (b >= 0 && view.overlaps_live(first, first + longint'(stim_cycles_of(ctrl_bl)) - 1)) begin
        put_col(dir, b, tag());
        return;
      end
    end
    if (chance(knobs.p_col_overflow) && view.free_slots() == 0) begin
      b = pick_bank_where_open(1);
      if (b >= 0) begin
        put_col(1'(rnd(2)), b, tag());
        return;
      end
    end
    if (chance(knobs.p_ref_open) && !all_closed()) begin
      put_ref();
      return;
    end
    if (chance(knobs.p_mrs_illegal)) begin
      bit [2:0] bl = ctrl_bl;
      bit [3:0] rl = ctrl_rl;
      bit [3:0] wl = ctrl_wl;
      case (rnd(
          3
      ))
        0: bl = rnd(2) != 0 ? 3'd0 : 3'(5 + rnd(3));
        1: rl = 4'(rnd(2));
        default: wl = 0;
      endcase
      // Reserved fields, or legal fields while banks are open or work is live.
      if (view.any_open() || view.live_count() > 0)
        put_mrs(int'(rnd(2)), ctrl_bl, ctrl_rl, ctrl_wl);
      else put_mrs(0, bl, rl, wl);
      return;
    end
    if (chance(knobs.p_pre_live)) begin
      b = pick_bank_live();
      if (b >= 0) begin
        put_pre(b);
        return;
      end
    end
    if (chance(knobs.p_prea_live) && view.live_count() > 0) begin
      put_prea();
      return;
    end
    if (chance(knobs.p_mode_change) && mrs_ok()) begin
      stim_cfg_t word = random_mode_word();
      put_mrs(0, word[10:8], word[7:4], word[3:0]);
      return;
    end
    // Legal choices and their weights.
    col_dir  = -1;
    col_bank = -1;
    begin
      bit dir = 1'(chance(knobs.write_share));
      bit blind_saved = blind_ok;
      int cands[$];
      blind_ok = blind_ok && chance(knobs.p_blind_col);
      // A pending configuration change is let through after a while.
      if (!(cfg_pending_since >= 0 && k - cfg_pending_since > 40)) begin
        foreach (ctrl_open[bb]) if (col_ok(dir, bb)) cands.push_back(bb);
        if (cands.size() == 0) begin
          dir = !dir;
          foreach (ctrl_open[bb]) if (col_ok(dir, bb)) cands.push_back(bb);
        end
      end
      if (cands.size() > 0) begin
        col_dir  = int'(dir);
        col_bank = cands[rnd(cands.size())];
      end
      blind_ok = blind_saved;
    end
    begin
      int cands[$];
      foreach (ctrl_open[bb]) if (ctrl_open[bb] && bank_quiet(bb)) cands.push_back(bb);
      pre_bank = cands.size() > 0 ? cands[rnd(cands.size())] : -1;
    end
    w[0] = col_bank >= 0 ? knobs.w_col : 0;
    w[1] = pick_bank_where_open(0) >= 0 ? knobs.w_act : 0;
    w[2] = pre_bank >= 0 ? knobs.w_pre : 0;
    w[3] = knobs.w_pre_closed;
    w[4] = view.live_after(k) == 0 && bus_busy_until <= k ? knobs.w_prea : 0;
    w[5] = all_closed() && !view.any_open() ? knobs.w_ref : 0;
    w[6] = mrs_ok() ? (view.mode_res == STIM_RES_UNKNOWN || !mode_agrees() ?
                       knobs.w_mrs_unknown : knobs.w_mrs) : 0;
    total = 0;
    foreach (w[i]) total += w[i];
    pick   = rnd(total);
    choice = -1;
    foreach (w[i]) begin
      if (choice < 0 && pick < w[i]) choice = i;
      else if (choice < 0) pick -= w[i];
    end
    case (choice)
      0: put_col(1'(col_dir), col_bank, tag());
      1: put_act(pick_bank_where_open(0), TB_ROW_W'($urandom));
      2: put_pre(pre_bank);
      3: begin
        // A precharge of a closed bank with nothing owed on it.
        b = pick_bank_where_open(0);
        if (b >= 0 && bank_quiet(b)) put_pre(b);
        else if (pre_bank >= 0) put_pre(pre_bank);
        else put_idle(1);
      end
      4: put_prea();
      5: put_ref();
      6: begin
        stim_cfg_t word;
        word = random_mode_word();
        if (chance(knobs.mrs_other_share))
          put_mrs(1 + int'(rnd((1 << TB_BA_W) - 1)), 3'(rnd(8)), word[7:4], word[3:0]);
        else if (mode_agrees()) put_mrs(0, word[10:8], word[7:4], word[3:0]);
        else put_mrs(0, ctrl_bl, ctrl_rl, ctrl_wl);
      end
      default: put_idle(1);
    endcase
  endfunction

  // Missing beats, wrong-direction strobes and orphan strobes.
  function void random_strobes();
    bit owed_wr = wr_bus.exists(k);
    bit owed_rd = rd_bus.exists(k);
    if ((owed_wr || owed_rd) && chance(knobs.p_missing_beat)) begin
      force_wr = 0;
      force_rd = 0;
      n_strobes_dropped++;
    end else if ((owed_wr || owed_rd) && chance(knobs.p_wrong_dir)) begin
      force_wr = int'(owed_rd);
      force_rd = int'(owed_wr);
      n_strobes_swapped++;
    end else if (!owed_wr && !owed_rd && chance(knobs.p_orphan)) begin
      case (rnd(
          3
      ))
        0: force_wr = 1;
        1: force_rd = 1;
        default: begin
          force_wr = 1;
          force_rd = 1;
        end
      endcase
      n_strobes_extra++;
    end
  endfunction
endclass

/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on DECLFILENAME */
