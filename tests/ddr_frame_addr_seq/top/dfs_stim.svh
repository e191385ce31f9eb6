// Stimulus of the top-level bench: a pin driver that holds one cycle's inputs
// and steps the clock, and a frame-store controller model that walks each
// configured stream through its region, with knobs for every kind of bad
// input, back-pressure, monitor reset in operation, cfg_apply and clear_sticky.

// Several small classes share this file, and their members are written and
// read through handles, which the lint's driven/used analysis does not follow.
/* verilator lint_off DECLFILENAME */
/* verilator lint_off UNUSEDSIGNAL */

// A configuration as the controller means it.
typedef struct {
  bit     map;
  bit     enable[TB_STREAMS];
  bit     dir[TB_STREAMS];
  longint base[TB_STREAMS];
  longint frame_len[TB_STREAMS];
  int     code[TB_STREAMS];
} dfs_cfg_t;

// One transfer as the controller issues it.
typedef struct {
  bit       outcome;
  bit [3:0] reason;
  bit       dir;
  longint   addr;
  bit [1:0] row_flag;
  int       code;
  bit [1:0] burst_flag;
} dfs_txn_t;

// ------------------------------------------------------------------ driver

class dfs_driver;
  dfs_vif_t                vif;
  dfs_pins_t               nxt;  // the pins of the cycle being prepared
  bit                      map;  // address map used to split linear addresses into fields
  bit                      scramble_cfg;  // change the configuration pins between applies
  longint                  n_transfers;
  longint                  n_stalls;
  longint                  n_resets;
  longint                  n_applies;
  longint                  n_clears;
  bit        [TB_TS_W-1:0] stamp;

  function new(dfs_vif_t vif_h);
    vif = vif_h;
    map = TB_MAP_RBC;
    scramble_cfg = 0;
    n_transfers = 0;
    n_stalls = 0;
    n_resets = 0;
    n_applies = 0;
    n_clears = 0;
    stamp = 0;
    nxt = '{default: 0};
    nxt.rst_n = 1'b0;
  endfunction

  static function longint rnd(longint range);
    if (range <= 1) return 0;
    return longint'({$urandom, $urandom} % 64'(range));
  endfunction

  // Splits a linear beat address into bank, row and column by the map.
  static function void split(bit map_sel, longint addr, output int bank, output longint row,
                             output longint col);
    longint cols = longint'(1) << TB_COL_W;
    longint rows = longint'(1) << TB_ROW_W;
    col = addr % cols;
    if (map_sel == TB_MAP_RBC) begin
      bank = int'((addr / cols) % longint'(TB_BANKS));
      row  = addr / (cols * TB_BANKS);
    end else begin
      row  = (addr / cols) % rows;
      bank = int'(addr / (cols * rows));
    end
  endfunction

  function longint now();
    return vif.cycle_no;
  endfunction

  function void drive_pins();
    vif.rst_n = nxt.rst_n;
    vif.s_txn_valid = nxt.valid;
    vif.s_txn_ready = nxt.ready;
    vif.s_txn_outcome = nxt.outcome;
    vif.s_txn_reason = nxt.reason;
    vif.s_txn_dir = nxt.dir;
    vif.s_txn_bank = nxt.bank;
    vif.s_txn_row = nxt.row;
    vif.s_txn_row_flag = nxt.row_flag;
    vif.s_txn_col = nxt.col;
    vif.s_txn_burst_len = nxt.burst_len;
    vif.s_txn_burst_flag = nxt.burst_flag;
    vif.s_txn_issue_ts = nxt.issue_ts;
    vif.s_txn_end_ts = nxt.end_ts;
    vif.cfg_apply = nxt.cfg_apply;
    vif.cfg_map = nxt.cfg_map;
    vif.cfg_enable = nxt.cfg_enable;
    vif.cfg_dir = nxt.cfg_dir;
    vif.cfg_base = nxt.cfg_base;
    vif.cfg_frame_len = nxt.cfg_frame_len;
    vif.cfg_burst_len = nxt.cfg_burst_len;
    vif.clear_sticky = nxt.clear_sticky;
  endfunction

  // Holds nxt on the pins for one cycle: returns just after the edge that
  // ends it, with the one-cycle controls lowered for the next cycle.
  task tick();
    drive_pins();
    @(posedge vif.clk);
    #1;
    stamp++;
    if (nxt.valid && nxt.ready) n_transfers++;
    if (nxt.valid && !nxt.ready) n_stalls++;
    nxt.valid = 0;
    nxt.cfg_apply = 0;
    nxt.clear_sticky = 0;
    nxt.ready = 1'($urandom);
    if (scramble_cfg) begin
      nxt.cfg_map = 1'($urandom);
      nxt.cfg_enable = TB_STREAMS'($urandom);
      nxt.cfg_dir = TB_STREAMS'($urandom);
      for (int s = 0; s < TB_STREAMS; s++) begin
        nxt.cfg_base[s*TB_ADDR_W+:TB_ADDR_W] = TB_ADDR_W'($urandom);
        nxt.cfg_frame_len[s*TB_ADDR_W+:TB_ADDR_W] = TB_ADDR_W'($urandom);
      end
      nxt.cfg_burst_len = (TB_STREAMS * 3)'($urandom);
    end
  endtask

  task idle(int cycles);
    repeat (cycles) tick();
  endtask

  // Monitor reset for the given number of cycles (rst_n low at their edges).
  task reset(int cycles);
    nxt.rst_n = 0;
    n_resets++;
    repeat (cycles) tick();
    nxt.rst_n = 1;
  endtask

  // Puts a configuration on the pins with cfg_apply for the next tick.
  function void set_apply(dfs_cfg_t cfg);
    nxt.cfg_apply = 1;
    nxt.cfg_map   = cfg.map;
    for (int s = 0; s < TB_STREAMS; s++) begin
      nxt.cfg_enable[s] = cfg.enable[s];
      nxt.cfg_dir[s] = cfg.dir[s];
      nxt.cfg_base[s*TB_ADDR_W+:TB_ADDR_W] = TB_ADDR_W'(cfg.base[s]);
      nxt.cfg_frame_len[s*TB_ADDR_W+:TB_ADDR_W] = TB_ADDR_W'(cfg.frame_len[s]);
      nxt.cfg_burst_len[s*3+:3] = 3'(cfg.code[s]);
    end
    map = cfg.map;
    n_applies++;
  endfunction

  // Puts a transfer on the tap for the next tick (valid and ready high).
  function void set_txn(dfs_txn_t t);
    int bank;
    longint row, col;
    split(map, t.addr, bank, row, col);
    nxt.valid = 1;
    nxt.ready = 1;
    nxt.outcome = t.outcome;
    nxt.reason = t.reason;
    nxt.dir = t.dir;
    nxt.bank = TB_BA_W'(bank);
    nxt.row = t.row_flag == TB_RES_KNOWN ? TB_ROW_W'(row) : TB_ROW_W'($urandom);
    nxt.row_flag = t.row_flag;
    nxt.col = TB_COL_W'(col);
    nxt.burst_len = 3'(t.code);
    nxt.burst_flag = t.burst_flag;
    nxt.issue_ts = stamp - TB_TS_W'(3 + rnd(20));
    nxt.end_ts = stamp;
  endfunction

  function void set_clear();
    nxt.clear_sticky = 1;
    n_clears++;
  endfunction

  // A transfer, offered for `stall` cycles with ready low first (the fields
  // held, as the valid/ready rule wants). Returns its pin cycle.
  task send(dfs_txn_t t, int stall, output longint pin_cycle);
    set_txn(t);
    for (int i = 0; i < stall; i++) begin
      nxt.valid = 1;
      nxt.ready = 0;
      tick();
    end
    nxt.valid = 1;
    nxt.ready = 1;
    pin_cycle = now();
    tick();
  endtask
endclass

// ------------------------------------------------------------------ controller

// The frame-store controller: its own position per stream, in-order walks,
// and the faults a test asks for.
class dfs_ctrl;
  dfs_cfg_t cfg;
  longint   pos      [TB_STREAMS];  // next address the controller means to use
  longint   last_addr[TB_STREAMS];
  longint   wraps    [TB_STREAMS];  // in-order wraps since the controller's anchor

  function new();
    cfg = empty_cfg();
    foreach (pos[s]) begin
      pos[s] = 0;
      last_addr[s] = 0;
      wraps[s] = 0;
    end
  endfunction

  static function dfs_cfg_t empty_cfg();
    dfs_cfg_t c;
    c.map = TB_MAP_RBC;
    for (int s = 0; s < TB_STREAMS; s++) begin
      c.enable[s] = 0;
      c.dir[s] = 0;
      c.base[s] = 0;
      c.frame_len[s] = 0;
      c.code[s] = 1;
    end
    return c;
  endfunction

  static function longint beats(int code);
    return longint'(1) << code;
  endfunction

  // A legal configuration: every stream enabled, disjoint regions of a few
  // bursts each, spread over the address space, some bases off any burst
  // alignment so that bursts run past the last column; half write, half read.
  static function dfs_cfg_t random_cfg(bit map_sel);
    dfs_cfg_t c;
    longint   slot = TB_ADDR_SPACE / longint'(TB_STREAMS);
    longint   cols = longint'(1) << TB_COL_W;
    c.map = map_sel;
    for (int s = 0; s < TB_STREAMS; s++) begin
      longint nb = 2 + dfs_driver::rnd(11);
      c.enable[s] = 1;
      c.dir[s] = (s % 2 == 0) ? TB_WRITE : TB_READ;
      c.code[s] = 1 + int'(dfs_driver::rnd(4));
      c.frame_len[s] = nb * beats(c.code[s]);
      // A base one column block from the start of the stream's slot, minus a
      // little, so the walk crosses column, bank and row boundaries.
      c.base[s] = longint'(s) * slot + cols * (1 + dfs_driver::rnd(64)) - dfs_driver::rnd(40);
    end
    return c;
  endfunction

  function void start(dfs_cfg_t c);
    cfg = c;
    for (int s = 0; s < TB_STREAMS; s++) begin
      pos[s] = c.base[s];
      last_addr[s] = c.base[s];
      wraps[s] = 0;
    end
  endfunction

  function longint region_end(int s);
    return cfg.base[s] + cfg.frame_len[s];
  endfunction

  // Moves the controller's position to a given address in the stream's region.
  function void place(int s, longint addr);
    pos[s] = addr;
  endfunction

  // The next in-order transfer of stream s (position advanced, wrap counted).
  function dfs_txn_t in_order(int s);
    dfs_txn_t t;
    t = make(s, pos[s]);
    advance(s, pos[s], beats(cfg.code[s]));
    return t;
  endfunction

  function void advance(int s, longint addr, longint step);
    last_addr[s] = addr;
    pos[s] = addr + step;
    if (pos[s] >= region_end(s)) begin
      pos[s] = cfg.base[s];
      wraps[s]++;
    end
  endfunction

  function dfs_txn_t make(int s, longint addr);
    dfs_txn_t t;
    t.outcome = TB_COMPLETE;
    t.reason = 0;
    t.dir = cfg.dir[s];
    t.addr = addr;
    t.row_flag = TB_RES_KNOWN;
    t.code = cfg.code[s];
    t.burst_flag = $urandom_range(0, 3) == 0 ? TB_RES_CONFIG : TB_RES_KNOWN;
    return t;
  endfunction

  // A random address inside stream s's region on its burst grid.
  function longint grid_addr(int s);
    longint nb = cfg.frame_len[s] / beats(cfg.code[s]);
    return cfg.base[s] + dfs_driver::rnd(nb) * beats(cfg.code[s]);
  endfunction
endclass
