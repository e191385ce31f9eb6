=====================================
ddr_cmd_monitor: block specification
=====================================

.. contents::
   :local:
   :depth: 1

Purpose
=======

``ddr_cmd_monitor`` is a passive monitor beside a memory controller. It sees
only the controller's command pins and data-phase strobes. From them alone it
rebuilds per-bank state, the open rows, the mode (burst length and latencies)
and every transaction, and it publishes one report per transaction, complete
or abandoned, each derived field carrying a resolution flag (unknown, known,
configured). It flags protocol trouble live: a one-cycle pulse, a sticky flag
and a saturating counter per error class. It drives nothing toward the
controller or the memory.

The subject, its vocabulary and its limits follow "DDR Monitors" (sections 2
to 9).

Block diagram
=============

::

   s_ddr_* ──► S0 regs ─► dcm_cmd_decode ─┬─ cmd ─► dcm_bank_tracker ─ abandon, verdict ─┐
                │                          │             │  bank table                    │
                │ strobes                  │             ▼                                ▼
                │                          │     dcm_consistency ◄── live slots ── dcm_pend_queue
                ▼                          │             │                      ▲    │  slot fields
         dcm_data_framer ◄─ windows, overlap ───────────────────────────────────┘    ▼
                │                          │             │                       dcm_report ─► m_txn_*
   cfg_* ─► dcm_sync_2ff ─► dcm_mode_state ◄─ mode write │
                              │ mode ─► queue, framer     ▼
                                                     dcm_status ─► pulses, sticky, counters

Parameters
==========

==============  =======  ====================================================
name            default  meaning and supported values
==============  =======  ====================================================
``BANKS``       16       banks; a power of two from 2 to 16
``ROW_W``       16       address pins and row width; 11 to 16
``COL_W``       10       column width, ``addr[COL_W-1:0]``; 4 to 10
``PEND_DEPTH``  8        pending-queue slots; 2 to 8
``TS_W``        16       time-stamp width; 8 to 32
``CNT_W``       16       saturating counter width; 4 to 32
==============  =======  ====================================================

Derived: ``BA_W = $clog2(BANKS)``, ``OCC_W = $clog2(PEND_DEPTH+1)``. The
mode fields and the precharge-all bit sit in ``addr[10:0]``, hence
``ROW_W >= 11`` and ``COL_W <= 10``. The design is built and tested at the
defaults and at ``BANKS=8, PEND_DEPTH=4`` (the *small set*).

Clock, resets, timing of the pins
=================================

One clock ``clk`` (100 MHz target). Every input other than the configuration
pins is synchronous to it.

*S0 and S1.* Every ``s_ddr_*`` pin is registered at each rising edge (S0),
during monitor reset too. All decisions are made in the following cycle (S1)
from the S0 registers and the state registers, and land at the next edge. So
the pins sampled at edge *e* act at edge *e+1*, provided ``rst_n`` is high at
edge *e+1*. ``clear_sticky`` and ``m_txn_ready`` act at the edge at which they
are sampled.

*Pin cycle.* "On the pins in cycle n" means held during cycle n and sampled at
the edge that ends it. A column command in pin cycle *p* with latency *L* has
its first data cycle in pin cycle *p+L*.

*Monitor reset* ``rst_n``: synchronous, active low; one cycle is enough and
the configuration pins need not be steady. At every edge with ``rst_n`` low:
every bank UNKNOWN, every slot FREE, counters, pulses, sticky flags, the
first-error capture and ``consistency_bank`` cleared, the time stamp 0, the blind counter loaded, the
report output register empty, the mode UNKNOWN, the stability filter and the
applied configuration word set to the invalid word, ``cfg_change_pending``
low. The configuration pins are taken afterwards by the normal rule ("After a
monitor reset", in "Mode state"). Releasing ``rst_n`` in the middle of traffic
is the late attach: the first pin cycle the monitor acts on is the one sampled
at the last edge with ``rst_n`` low.

*Observed device reset* ``s_ddr_reset_n`` is a pin like the others, not a
reset of the monitor (see "Order of effects").

*Time stamp.* ``ts`` is the monitor's own ``TS_W``-bit cycle counter: 0 at
every edge with ``rst_n`` low, +1 (wrapping) at every other edge. An event
acted on in an S1 cycle is stamped with the value ``ts`` holds during that
cycle; the first S1 cycle after reset has stamp 0.

*Outputs.* Every output is driven directly by a flop. An event decided in S1
cycle *c* shows on a pulse, counter, sticky flag or report in cycle *c+1*.

Top-level ports
===============

=========================  ======  ==========  ================================================
port                       dir     width       meaning
=========================  ======  ==========  ================================================
``clk``                    in      1           command clock
``rst_n``                  in      1           monitor reset, synchronous, active low
``s_ddr_reset_n``          in      1           observed device reset pin, active low
``s_ddr_cs_n``             in      1           chip select, active low
``s_ddr_ras_n``            in      1           row strobe, active low
``s_ddr_cas_n``            in      1           column strobe, active low
``s_ddr_we_n``             in      1           write enable, active low
``s_ddr_ba``               in      BA_W        bank address / mode-register select
``s_ddr_addr``             in      ROW_W       row, column, mode fields, precharge-all bit
``s_ddr_wrdata_en``        in      1           controller drives write data this cycle (2 beats)
``s_ddr_rddata_valid``     in      1           read data returns this cycle (2 beats)
``cfg_valid``              in      1           configuration word is valid (quasi-static)
``cfg_burst_len``          in      3           burst-length code, as in mode register 0
``cfg_read_lat``           in      4           read latency, as in mode register 0
``cfg_write_lat``          in      4           write latency, as in mode register 0
``clear_sticky``           in      1           clears sticky flags, counters, first-error capture
``m_txn_valid``            out     1           a report is on ``m_txn_*``
``m_txn_ready``            in      1           the consumer takes the report at this edge
``m_txn_outcome``          out     1           0 complete, 1 abandoned
``m_txn_reason``           out     4           reason code (table below); 0 when complete
``m_txn_dir``              out     1           0 read, 1 write
``m_txn_bank``             out     BA_W        bank
``m_txn_row``              out     ROW_W       row; 0 when the row flag is UNKNOWN
``m_txn_row_flag``         out     2           resolution of the row (never CONFIG)
``m_txn_col``              out     COL_W       column
``m_txn_burst_len``        out     3           burst-length code; 0 when the burst flag is UNKNOWN
``m_txn_burst_flag``       out     2           resolution of burst length and latency
``m_txn_issue_ts``         out     TS_W        stamp of the column command's S1 cycle
``m_txn_end_ts``           out     TS_W        stamp of the S1 cycle it completed or was abandoned
``err_pulse``              out     5           one-cycle pulse per error class (bit = class)
``err_sticky``             out     5           sticky flag per error class
``illegal_cmd_count``      out     CNT_W       saturating count, class ILLEGAL_CMD
``orphan_data_count``      out     CNT_W       saturating count, class ORPHAN_DATA
``overflow_count``         out     CNT_W       saturating count, class OVERFLOW
``data_incomplete_count``  out     CNT_W       saturating count, class DATA_INCOMPLETE
``divergence_count``       out     CNT_W       saturating count, class DIVERGENCE
``completed_count``        out     CNT_W       reports published complete
``abandoned_count``        out     CNT_W       reports published abandoned
``unjudged_strobe_count``  out     CNT_W       strobe cycles not judged (blind interval)
``first_err_valid``        out     1           an error was captured since the last clear
``first_err_class``        out     3           its class
``first_err_bank``         out     BA_W        its bank (rules below)
``first_err_ts``           out     TS_W        its stamp
``consistency_err``        out     1           sticky: the two bank routes disagreed
``consistency_bank``       out     BA_W        first divergent bank since the last clear
``mode_burst_len``         out     3           mode in force: burst-length code (0 if UNKNOWN)
``mode_read_lat``          out     4           mode in force: read latency (0 if UNKNOWN)
``mode_write_lat``         out     4           mode in force: write latency (0 if UNKNOWN)
``mode_res``               out     2           resolution of the mode in force
``cfg_change_pending``     out     1           a pin change waits for the queue to drain
``occupancy``              out     OCC_W       slots not FREE
=========================  ======  ==========  ================================================

Encodings
=========

=================  =====================================================================
set                values
=================  =====================================================================
resolution         0 UNKNOWN, 1 KNOWN, 2 CONFIG (3 unused)
bank state         0 UNKNOWN, 1 CLOSED, 2 OPEN
slot life          0 FREE, 1 LIVE, 2 DONE (complete, unpublished), 3 ABANDONED (unpublished)
reason             0 NONE, 1 PRECHARGE, 2 PRECHARGE_ALL, 3 DEVICE_RESET, 4 ILLEGAL_CMD,
                   5 CLOSED_BANK, 6 DATA_CONFLICT, 7 DATA_INCOMPLETE, 8 UNFRAMED
error class        0 ILLEGAL_CMD, 1 ORPHAN_DATA, 2 OVERFLOW, 3 DATA_INCOMPLETE, 4 DIVERGENCE
command kind       0 DESELECT, 1 NOP, 2 ACTIVATE, 3 READ, 4 WRITE, 5 PRECHARGE,
                   6 PRECHARGE_ALL, 7 REFRESH, 8 MODE_WRITE, 9 RESERVED
=================  =====================================================================

All of them live in the constants header ``rtl/dcm_defs.vh``.

Command decode
==============

The project's own truth table, on the S0-registered pins. ``x`` is "any".

======  =======  =======  ======  ========  ==============  ===============================
cs_n    ras_n    cas_n    we_n    addr[10]  command         fields
======  =======  =======  ======  ========  ==============  ===============================
1       x        x        x       x         DESELECT        none
0       1        1        1       x         NOP             none
0       0        1        1       x         ACTIVATE        bank ``ba``, row ``addr``
0       1        0        1       x         READ            bank ``ba``, column ``addr[COL_W-1:0]``
0       1        0        0       x         WRITE           bank ``ba``, column ``addr[COL_W-1:0]``
0       0        1        0       0         PRECHARGE       bank ``ba``
0       0        1        0       1         PRECHARGE_ALL   none
0       0        0        1       x         REFRESH         none
0       0        0        0       x         MODE_WRITE      register ``ba``, fields in ``addr``
0       1        1        0       x         RESERVED        none
======  =======  =======  ======  ========  ==============  ===============================

While the S0-registered ``s_ddr_reset_n`` is low (device reset), the decoder
reports DESELECT: commands are not decoded.

Mode register
=============

``MODE_WRITE`` with ``ba == 0`` writes mode register 0, the only one tracked.
A mode write with any other ``ba`` changes nothing the monitor tracks, but the
bank and live-transaction conditions of the legality table apply to it, with
their effects: an illegal one abandons all live transactions and makes the
mode UNKNOWN.

=========  ==========  ====================================================================
field      bits        encoding
=========  ==========  ====================================================================
burst      addr[2:0]   1: 2 beats (1 data cycle), 2: 4 beats (2), 3: 8 beats (4),
                       4: 16 beats (8); 0, 5, 6, 7 reserved
read lat   addr[6:3]   2 to 15 cycles; 0 and 1 reserved
write lat  addr[10:7]  1 to 15 cycles; 0 reserved
=========  ==========  ====================================================================

The data phase lasts ``D = 2**(code-1)`` cycles; each strobe cycle carries two
beats. Latency is counted from the column command's pin cycle to its first data
pin cycle. A mode-register-0 write with any reserved field is illegal.

The configuration pins use the same encodings. A configuration word is *valid*
when ``cfg_valid`` is high and all three fields are legal; a word with a
reserved field is treated as ``cfg_valid`` low.

Bank state and legality
=======================

State per bank: UNKNOWN, CLOSED, or OPEN with a row. After monitor reset every
bank is UNKNOWN. UNKNOWN is left only by an ACTIVATE, a PRECHARGE, a
PRECHARGE_ALL or a device reset; nothing defaults it. A command whose legality
depends on an UNKNOWN bank is not judged: it is accepted, and what it derives
is flagged UNKNOWN.

In the table, *live* means slots in life LIVE after this cycle's strobes.
*Illegal* raises the ILLEGAL_CMD class.

=================  ====================================  ========  ===========================================  =====================
command            condition                             verdict   abandons (reason)                            bank result
=================  ====================================  ========  ===========================================  =====================
ACTIVATE b         b OPEN                                illegal   b's live (ILLEGAL_CMD)                       b UNKNOWN
ACTIVATE b         b CLOSED or UNKNOWN                   legal     none                                         b OPEN, row = addr
READ/WRITE b       b OPEN                                legal     none                                         unchanged
READ/WRITE b       b UNKNOWN                             not       none                                         unchanged
                                                         judged
READ/WRITE b       b CLOSED                              illegal   none; itself published CLOSED_BANK           unchanged
PRECHARGE b        any                                   legal     b's live (PRECHARGE)                         b CLOSED
PRECHARGE_ALL      any                                   legal     all live (PRECHARGE_ALL)                     all CLOSED
REFRESH            no bank OPEN                          legal     none                                         unchanged
REFRESH            some banks OPEN                       illegal   those banks' live (ILLEGAL_CMD)              those banks UNKNOWN
MODE_WRITE         a bank OPEN, or any live, or a        illegal   all live (ILLEGAL_CMD)                       unchanged; mode
                   reserved field (register 0)                                                                  UNKNOWN
MODE_WRITE r       otherwise                             legal     none                                         unchanged; r = 0:
                                                                                                                mode KNOWN
RESERVED           any                                   illegal   all live (ILLEGAL_CMD)                       all UNKNOWN
DESELECT, NOP      any                                   legal     none                                         unchanged
=================  ====================================  ========  ===========================================  =====================

A MODE_WRITE with banks UNKNOWN and none OPEN is not judged on them: it is
accepted, and a register-0 write makes the mode KNOWN (the fields were seen on
the pins). A REFRESH leaves UNKNOWN banks UNKNOWN.

A READ or WRITE (a *column command*) is then classified, first match wins:

=====  ==========================================  ===============================================
order  condition                                   result
=====  ==========================================  ===============================================
1      no slot is FREE at the start of the cycle   dropped: OVERFLOW class, no report
2      bank CLOSED                                 slot ABANDONED at once, CLOSED_BANK
3      mode UNKNOWN                                slot ABANDONED at once, UNFRAMED
4      its window overlaps a live window           slot ABANDONED at once, DATA_CONFLICT (illegal)
5      otherwise                                   slot LIVE with its window
=====  ==========================================  ===============================================

The error classes are raised whatever the slot outcome: a READ to a CLOSED
bank with no free slot raises ILLEGAL_CMD and OVERFLOW. DATA_CONFLICT raises
ILLEGAL_CMD when rows 2 and 3 do not apply, free slot or not. A column command
published at once owns no window.

Snapshot at allocation: direction, bank, column; row = the bank's row and row
flag KNOWN if the bank is OPEN, else row 0 and flag UNKNOWN; burst code and
burst flag = the mode in force (code 0 if UNKNOWN); issue stamp = now; for
rows 2 to 4 the end stamp = now.

Order of effects inside one S1 cycle
====================================

1. **Device reset.** If the S0 ``s_ddr_reset_n`` is low: every LIVE slot is
   ABANDONED (DEVICE_RESET), every bank CLOSED, the mode taken from the
   accepted configuration word (CONFIG) if valid, else UNKNOWN, any pending
   request dropped. No command is decoded and no strobe is judged. Steps 2 to 4
   do nothing.
2. **Strobes** of this cycle against the active window (framing, below).
3. **The command**, against bank state and the slots left LIVE after step 2.
4. **A pending configuration request**, applied if no slot is LIVE after steps
   2 and 3.

Consequences: a transaction whose last beat is in the same cycle as a
PRECHARGE of its bank completes; a legal MODE_WRITE needs the queue idle after
this cycle's strobes; a request applied in step 4 overrides an illegal mode
write's UNKNOWN in the same cycle.

Mode state
==========

The mode in force is ``(res, burst code, read lat, write lat)``. Whenever
``res`` is UNKNOWN the three fields are 0.

Configuration path. ``{cfg_valid, cfg_burst_len, cfg_read_lat,
cfg_write_lat}`` passes through ``dcm_sync_2ff`` (two flops per bit, not
reset: they refill from the pins at every edge, and a reset would add a path
into a flop that may be metastable). The synchronized word is normalised: an
invalid word becomes all zeros, the *invalid word*. It is then filtered:
``prev <= word`` every edge, and ``accepted <= word`` at an edge where
``word == prev``. A word is therefore accepted only after it has been
identical on two consecutive cycles, so a multi-bit change whose bits reach
the pins less than one clock period apart is never accepted mid-skew.
``prev`` and ``accepted`` are control state, reset to the invalid word. In
the first cycle after a monitor reset the synchronizer still holds a sample
taken before the last reset edge (a power-up value if the clock had not run
before it), so the filter sees the invalid word in that cycle: only pin
samples taken from the last reset edge on are ever accepted.

The monitor keeps ``applied``, the last accepted word it acted on. A *pending
request* exists while ``accepted != applied``; ``cfg_change_pending`` is a flop
equal to that comparison at every edge (low after a monitor reset, where both
are the invalid word). Per edge, first rule that applies:

==========================================  =================================================================
event                                       effect
==========================================  =================================================================
``rst_n`` low                               mode UNKNOWN; ``prev``, ``accepted`` and ``applied`` = invalid
                                            word
device reset (step 1)                       mode = accepted word (CONFIG) if valid, else UNKNOWN;
                                            ``applied = accepted``
legal MODE_WRITE to register 0 (step 3)     mode = its fields, KNOWN; ``applied = accepted``: the pending
                                            request is discarded
otherwise                                   an illegal MODE_WRITE makes the mode UNKNOWN; then, if a request
                                            is pending and no slot is LIVE after steps 2 and 3:
                                            ``applied = accepted`` and, if the word is valid, mode = word
                                            (CONFIG); if not valid, a CONFIG mode becomes UNKNOWN and a
                                            KNOWN or UNKNOWN mode is left alone
==========================================  =================================================================

The request is judged on the registered ``accepted`` and ``applied`` at the
start of the cycle; a word accepted at the same edge waits for the next cycle.
If the queue never drains the request waits; that is the specified behaviour,
not a hang. Each slot snapshots the mode at allocation, so a change never
re-frames a transaction in flight. Rows have no configuration path: a row flag
is never CONFIG.

*After a monitor reset.* Cycle 0 is the last cycle with ``rst_n`` low on the
pins; cycle *c* (1, 2, ...) follows it, with stamp *c-1*. Let *k* >= 1 be the
first cycle whose configuration pins, normalised, equal those of cycle *k-1*,
and *W* that word; with steady pins *k* = 1. Pins before cycle 0 are never
seen, so a change during reset only matters from cycle 0 on, and a change at
or after cycle 0 only makes *k* later. With no mode write and no device reset
meanwhile:

=============  ==========================  ===============  ==================  ======================
cycle          filter's word (pins of)     ``accepted``     mode outputs        ``cfg_change_pending``
=============  ==========================  ===============  ==================  ======================
1              invalid word (masked)       invalid          UNKNOWN, fields 0   0
2 to *k+2*     cycle *c-2*                 invalid          UNKNOWN, fields 0   0
*k+3*          cycle *k+1*                 *W*              UNKNOWN, fields 0   1 if *W* is valid
*k+4* on       cycle *c-2*                 *W* or later     CONFIG, *W*         0 until the pins
                                                                                change again
=============  ==========================  ===============  ==================  ======================

*W* is accepted at the edge ending cycle *k+2* and, since no slot can be LIVE
while the mode is UNKNOWN, applied at the edge ending cycle *k+3* by the
normal rule. At the earliest (steady pins) the mode is UNKNOWN in cycles 1 to
4, ``cfg_change_pending`` is high in cycle 4 and the mode is CONFIG from cycle
5. If *W* is the invalid word nothing is pending and the mode stays UNKNOWN
until a legal mode write. The blind counter is loaded while the mode is
UNKNOWN, so with *W* valid it holds 23 in cycle *k+4* and reaches 0 in cycle *k+27*: unowned
strobes are counted as unjudged in cycles 1 to *k+26* and judged from cycle
*k+27* (28 at the earliest). A legal mode write acted on in a cycle up to
*k+2* makes the mode KNOWN with ``applied`` still the invalid word, so *W*
then waits as a pending request and is applied (CONFIG) in the first cycle
that ends with no slot LIVE; one from cycle *k+3* on discards the request, as
any mode write does. A device reset before cycle *k+3* takes the invalid
word (mode UNKNOWN) and *W* follows as above.

Data framing
============

A LIVE slot allocated in S1 cycle *c* with latency ``L`` (read latency for a
READ, write latency for a WRITE) and ``D`` data cycles owns the S1 cycles
``c+L`` to ``c+L+D-1``: its window. The framer keeps per slot ``start`` (cycles
until the window) and ``end`` (cycles until its last cycle), set at allocation
to ``L-1`` and ``L+D-2`` and decremented each cycle (``start`` stops at 0).
The window is *active* in a cycle where the slot is LIVE and ``start == 0``. At
most one window is active in any cycle, because overlap is refused at
allocation.

In step 2 of each cycle (not during device reset):

===============================================  ===========================================
this cycle                                       result
===============================================  ===========================================
active window, its direction's strobe high       a beat; when ``end == 0`` the slot is DONE
active window, its direction's strobe low        ABANDONED at once (DATA_INCOMPLETE); the
                                                 slot owns nothing afterwards
a strobe high with no active window of its       unowned: ORPHAN_DATA if judged, else counted
direction                                        in ``unjudged_strobe_count``
===============================================  ===========================================

At most one ORPHAN_DATA event and one unjudged count per cycle, whichever
strobes caused it. An abandoned transaction owns no data, so its later strobes
are unowned.

*Overlap.* A column command in cycle *c* with ``L, D`` overlaps a slot that is
LIVE after step 2 when ``L <= end`` and ``start <= L+D-1`` (both relative to
cycle *c*), for either direction.

*Blind interval.* Unowned strobes are judged only when there is no device
reset, the mode is not UNKNOWN and the blind counter is 0. The blind counter is
loaded with 23 (the longest latency, 15, plus the longest data phase, 8) at
every edge with ``rst_n`` low, device reset or the mode UNKNOWN at the start of
the cycle, and otherwise counts down to 0. So strobes are not judged while the
mode is UNKNOWN (as it is after every monitor reset, so data of commands
issued before a late attach is not judged), for 23 cycles after it leaves
UNKNOWN and for 23 cycles after a device reset. During device reset, every cycle with a strobe high counts as
unjudged.

Pending queue
=============

``PEND_DEPTH`` slots in flops, each with a life (FREE, LIVE, DONE, ABANDONED),
a reason, the snapshot fields, the end stamp and its window. A column command
takes the lowest-numbered slot FREE at the start of the cycle; a slot released
in a cycle is FREE from the next. Age order is kept as a matrix: bit
``i*PEND_DEPTH+j`` of ``slot_older_flat`` is 1 when slot *j* holds an earlier
column command than slot *i* (meaningful while both are occupied).

*Live* means life LIVE: a window still to come or in progress. DONE and
ABANDONED slots are finished, waiting for the report register; they do not
hold back a configuration change but they do count in ``occupancy``.

Abandonment applies to LIVE slots only; the reason is recorded and the end
stamp set to now. Per slot and cycle, in this order: monitor reset (FREE);
captured by the report (FREE); device reset; complete; missed beat; abandoned
by the command; allocation.

*Overflow.* A column command finding no FREE slot is dropped. The OVERFLOW
class pulses, its sticky flag sets and its counter increments, in exactly the
cycles a column command is dropped. A stalled consumer backs reports up into
the queue, which then overflows like any other.

Report
======

A slot's report goes out through one output register, ``m_txn_*``. In each
cycle in which the register can load (``!m_txn_valid || m_txn_ready``):

1. the oldest *kept* slot is loaded: a slot that finished in step 2 of an
   earlier cycle while the register could not load, so DONE, or ABANDONED
   with reason DATA_INCOMPLETE, at the start of the cycle;
2. else a transaction finishing in this cycle's step 2 is loaded directly
   from its slot: one completing (outcome 0), else one abandoned
   DATA_INCOMPLETE by a missed beat (outcome 1); at most one window is
   active, so there is at most one such transaction;
3. else the oldest finished slot (DONE or ABANDONED at the start of the cycle,
   so here one abandoned by a command or a device reset) is loaded;
4. else ``m_txn_valid`` goes low.

Oldest is by column command (the age matrix). The slot loaded is FREE from the
next cycle. While ``m_txn_valid && !m_txn_ready`` every ``m_txn_*`` output
holds; a transaction completing or missing its beat then is kept, as DONE or
as ABANDONED DATA_INCOMPLETE, and so is one finishing in step 2 while a kept
slot takes the register. So the transactions that finish in step 2 are
published in the order in which they finished. Kept slots go by column
command; within one direction that is the order of their windows (one latency,
windows never overlap). A later column command of the other direction with a
shorter latency can finish first; if both were kept, they go in command order.
A missed beat takes the same route as a last beat because otherwise, in a
back-to-back stream, a completion in every later cycle would take the register
first and its slot would stay occupied until the stream ends, dropping column
commands as OVERFLOW. A transfer happens at an edge where ``m_txn_valid &&
m_txn_ready``. A LIVE transaction is never published.

No report is loaded at an edge with ``rst_n`` low. While ``m_txn_valid`` is
low the other ``m_txn_*`` outputs are free (unknown after reset). Field values: outcome 0
and reason NONE for a complete transaction, outcome 1
with a non-zero reason for an abandoned one; the snapshot fields; end stamp =
the S1 cycle it completed or was abandoned.

*Latency.* With ``m_txn_ready`` high since the last kept slot was loaded, a
transaction whose last beat is on the pins in cycle *n* has ``m_txn_valid``
high with its report in cycle *n+2* (the report register loads at the end of
the S1 cycle *n+1*). The target is at most 2 cycles; the design gives exactly
2. A transaction whose beat is missing in pin cycle *n* is reported in cycle
*n+2* in the same way. With ``m_txn_ready`` high throughout nothing is ever
kept. After a stall, the reports that follow it wait behind the kept slots
until they have gone. A transaction abandoned by a command is loaded, oldest
first, in a cycle with nothing kept and nothing finishing in step 2.

Counters ``completed_count`` and ``abandoned_count`` count reports as they are
loaded into the output register.

The second route and consistency_err
====================================

The bank tracker is the event route. The transaction route derives from the
LIVE slots alone: a bank is open if a LIVE slot addresses it, and the rows that
LIVE slots with a KNOWN row flag expect. Both are registered and updated at the
same edges, so they are compared every cycle on the registered state. A LIVE
slot *s* on bank *b* diverges when

* *b* is CLOSED, or
* *s* has a KNOWN row and *b* is UNKNOWN, or OPEN with another row.

A LIVE slot with an UNKNOWN row on an OPEN or UNKNOWN bank agrees. A cycle with
any divergent slot raises the DIVERGENCE class (pulse, sticky, counter, one per
cycle); ``consistency_err`` is that class's sticky flag, and
``consistency_bank`` captures the lowest-numbered divergent bank of the first
divergent cycle since the last clear. In a correct design it never fires; the
tests force the bank table from the bench to show that it can.

Error classes and status
========================

======================  ======================================================  =================
class                   raised in an S1 cycle when                              first_err_bank
======================  ======================================================  =================
0 ILLEGAL_CMD           a command is illegal (legality table) or a column       ``ba`` of the
                        command's window overlaps a live window                 command
1 ORPHAN_DATA           a judged strobe is unowned                              0
2 OVERFLOW              a column command is dropped                             ``ba`` of the
                                                                                command
3 DATA_INCOMPLETE       the active window's strobe is missing                   the slot's bank
4 DIVERGENCE            any LIVE slot diverges (previous section)               lowest divergent
                                                                                bank
======================  ======================================================  =================

Per class: ``err_pulse[k]`` is high in the cycle after each S1 cycle in which
the class was raised; ``err_sticky[k]`` holds it until cleared; the counter
adds one per such cycle and saturates at ``2**CNT_W-1``.
``unjudged_strobe_count`` adds one per cycle with an unjudged unowned strobe.

*First-error capture.* The first cycle with any class raised after reset or a
clear records ``first_err_valid``, the class (lowest index among those raised
in that cycle), the bank above and the stamp. Later errors do not change it.
With ``first_err_valid`` low the other fields are 0.

``clear_sticky`` high at an edge clears every sticky flag, counter, the
first-error capture and ``consistency_bank``, and takes in the events of that
same S1 cycle afresh: a class raised in that cycle sets its sticky flag, counts
1, and may be captured as the first error. Nothing is dropped by a clear.
Pulses, the mode and the queue are not affected.

What the monitor cannot see
===========================

Following "DDR Monitors", section 9: nothing electrical, nothing in the
array, no payload (``s_ddr_*`` carries no data; integrity belongs to a
companion block), no internal correction, and no mode state it did not
witness: after a late attach without valid configuration pins, the mode stays
UNKNOWN until a mode write is observed, and every column command until then is
published UNFRAMED. Configuration pins are only as independent as their source
("DDR Monitors", section 7), which is why their flag is CONFIG and not KNOWN.
A missed command corrupts both bank routes alike; the consistency pin cannot
catch it ("DDR Monitors", section 17).

Not in this block: refresh obligations, command spacing, frame-address
sequences and payload CRCs, each a companion block.

Units and their interfaces
==========================

==================  ===================================================================
unit                owns
==================  ===================================================================
dcm_cmd_decode      S0 registers of every ``s_ddr_*`` pin; the truth table; mode fields
                    and their reserved check (``cmd_mr0``, ``cmd_mode_reserved`` are
                    high only for a MODE_WRITE to register 0)
dcm_bank_tracker    bank table; legality; abandon mask and reason; ``illegal_evt``;
                    ``mr0_write_legal``, ``mode_write_illegal``
dcm_mode_state      synchronizer (through dcm_sync_2ff), filter, ``applied``, mode
                    registers, ``cfg_change_pending``
dcm_sync_2ff        two flops per bit; the only synchronizer in the design
dcm_pend_queue      slots, snapshot, life, reason, end stamp, age matrix, classification
                    of column commands, occupancy, overflow and conflict events
dcm_data_framer     windows, beats, missed beats, orphan and unjudged strobes, blind
                    counter, overlap verdict
dcm_report          output register, selection, slot release, report counters' events
dcm_consistency     transaction route and the comparison (combinational on registers)
dcm_status          time stamp, pulses, sticky flags, counters, first-error capture,
                    ``consistency_err`` and ``consistency_bank``
==================  ===================================================================

Signals between units (all S1 combinational unless marked registered):

==========================  ==================  ===================================================
signal                      from -> to          meaning
==========================  ==================  ===================================================
``dev_reset``               decode -> all       S0 ``s_ddr_reset_n`` low
``cmd_kind/bank/row/col``   decode -> tracker,  decoded command (DESELECT during device reset)
                            queue, status
``cmd_mode_bl/rl/wl``       decode -> mode      mode-register-0 fields
``bank_state/row_flat``     tracker -> consist  registered bank table, ``BS_W``/``ROW_W`` per bank
``cmd_bank_state/row``      tracker -> queue    registered state and row of ``cmd_bank``
``abandon_banks/reason``    tracker -> queue    banks whose LIVE slots this command abandons
``any_live_after_strobes``  queue -> tracker    a slot LIVE after step 2
``any_live_next``           queue -> mode       a slot LIVE after steps 2 and 3
``slot_*_flat``             queue -> report,    registered slot fields, slot *s* at bits
                            consistency         ``[s*W +: W]``
``slot_live, slot_dir``     queue -> framer     registered life == LIVE, direction
``alloc_live``              queue -> framer     one-hot: slot allocated LIVE this cycle
``col_lat, col_cycles``     queue -> framer     ``L`` and ``D`` of this cycle's column command
``col_overlap``             framer -> queue     overlap verdict (row 4 of the classification)
``slot_complete``           framer -> queue,    one-hot: last beat this cycle
                            report
``slot_incomplete``         framer -> queue,    one-hot: missed beat this cycle
                            report
``slot_release``            report -> queue     one-hot: slot captured into the output register
``ts_now``                  status -> queue,    registered time stamp
                            report
==========================  ==================  ===================================================
