=========================================
ddr_frame_addr_seq: block specification
=========================================

.. contents::
   :local:
   :depth: 1

Purpose
=======

A frame store writes each captured frame into a buffer region in raster order
and reads frames out the same way. ``ddr_frame_addr_seq`` taps a transaction
stream carrying the report fields of ``ddr_cmd_monitor`` (outcome, reason,
direction, bank, row and its flag, column, burst length and its flag, time
stamps) and checks that each configured frame-buffer stream walks its region
in order: every burst at the address right after the previous one, the region's
end wrapping to its base, no early restart, no hole, no wrong burst length.

The tap is passive: ``s_txn_valid`` and ``s_txn_ready`` are both inputs, and a
transfer is a cycle with both high. The block drives nothing back. Its inputs
wire straight onto the monitor's ``m_txn_*`` outputs, but it is usable alone
with any source that carries the same fields and encodings.

What the block judges follows "DDR Monitors", sections 5 and 6: a position it
has not witnessed is unknown, never a default, and a transfer without an
address (row flag UNKNOWN) is counted, not judged.

Block diagram
=============

::

                     cfg_* , cfg_apply
                          │
                          ▼
                    ┌────────────┐ map, enable, dir, base, end, burst ──────────┐
                    │ dfs_config │ check_now (restart), active, applied         │
                    └────────────┘── CONFIG event ──────────────────────┐       │
                          │ map                                         │       │
                          ▼                                             │       ▼
   s_txn_* ──► ┌─────────┐ addr, flags ┌──────────────────┐ claim, addr, │ ┌──────────────┐
   (T regs)    │ dfs_tap │────────────►│ dfs_region_match │ next, wrap,  ├►│ dfs_status   │─► err_*,
               └─────────┘   (S1)      │  (M regs)   (S2) │ at_base ...  │ │              │   counts,
                                       └──────────────────┘──────┐       │ └──────────────┘   first_err_*
                                                   │ unplaced    ▼       │        ▲
                                                   │       ┌────────────────────┐ │ jump, short,
                                                   └──────►│ dfs_stream_tracker │─┘ lost, burst
                                                           │   x STREAMS   (S2) │─► stream_*
                                                           └────────────────────┘

Parameters
==========

============  =======  ======================================================
name          default  meaning and supported values
============  =======  ======================================================
``STREAMS``   4        frame-buffer streams; 1 to 8
``BANKS``     16       banks, as the monitor; a power of two from 2 to 16
``ROW_W``     16       row width, as the monitor; 4 to 16
``COL_W``     10       column width, as the monitor; 4 to 10
``TS_W``      16       width of the tapped time stamps, as the monitor; 8 to 32
``CNT_W``     16       saturating counter width, as the monitor; 4 to 32
============  =======  ======================================================

Derived: ``BA_W = $clog2(BANKS)``, ``ADDR_W = ROW_W + BA_W + COL_W`` (the
linear beat address, 30 bits at the defaults). ``first_err_stream`` is 3 bits
whatever ``STREAMS``. The design is built and tested at the defaults and at
``STREAMS=2, BANKS=8`` (the *small set*, ``-GSTREAMS=2 -GBANKS=8``; the bench
define is ``DFS_SMALL``). ``BANKS=8`` matches the monitor's small set, so the
system case wires the two blocks at both sets.

Clock, reset and the cycle convention
=====================================

One clock ``clk`` (100 MHz target); every input is synchronous to it,
the configuration inputs included (quasi-static, taken only on ``cfg_apply``).

*Pin cycle.* "On the pins in cycle n" means held during cycle n and sampled at
the edge that ends it, called edge *n*. A register loaded at edge *n* shows its
new value in cycle *n+1*.

*Reset* ``rst_n``: synchronous, active low, any length. At every edge with
``rst_n`` low every register of the block is cleared (table below), and
``cfg_apply``, ``clear_sticky`` and the tap are ignored. Releasing ``rst_n`` in
the middle of traffic is a late attach: the first transfer seen is the one on
the pins in the cycle whose ending edge is the first with ``rst_n`` high. A
transfer is lost if ``rst_n`` is low at either of the two edges after it is
sampled (the pipeline registers are cleared).

=====================================  ===============================================
register group                         value after an edge with ``rst_n`` low
=====================================  ===============================================
tap (T) and match (M) registers        empty (valid 0), every field 0
configuration registers                every stream disabled, base, end and burst 0,
                                       map 0 (row-bank-column), check flag 0
``cfg_applied``, ``stream_active``,    0: nothing is judged before the first
``stream_cfg_err``                     ``cfg_apply`` after reset
positions                              every stream unknown, expected address 0,
                                       frame count 0
per-stream error flag and address      0
status                                 pulses, sticky flags, counters and the
                                       first-error capture 0
=====================================  ===============================================

So every output is 0 in the cycle after an edge with ``rst_n`` low.

*Pipeline and latency.* Three register stages; every output is driven
directly by a flop.

==========  ====================  ===============================================================
cycle       stage                 what happens
==========  ====================  ===============================================================
n           pins                  a transfer: ``s_txn_valid && s_txn_ready``
edge n      T (``dfs_tap``)       its fields are registered
n+1         S1 (match)            linear address, address map, row and burst flags, region
                                  compare against every enabled stream of its direction
edge n+1    M (``dfs_region_      match result registered with the matched stream's base, end
            match``)              and step
n+2         S2 (judge)            claim (matched stream active), verdict, next expected address,
                                  wrap; error events
edge n+2    tracker, status       positions, frame counts, pulses, sticky flags, counters,
                                  first-error capture, per-stream error flag and address
n+3         outputs               all of the above visible
==========  ====================  ===============================================================

A transfer on the pins in cycle *n* has its error pulse high in cycle *n+3*
and every output it changes shows the change from cycle *n+3*. The block takes
one transfer per clock, with no back-pressure and no gap: transfers in
consecutive cycles are judged in consecutive cycles, each against the position
left by the one before.

Top-level ports
===============

``S`` is ``STREAMS``. Per-stream buses hold stream *s* at bits ``[s*W +: W]``.

=========================  ======  ============  ===================================================
port                       dir     width         meaning
=========================  ======  ============  ===================================================
``clk``                    in      1             clock
``rst_n``                  in      1             synchronous reset, active low
``s_txn_valid``            in      1             tapped stream: a report is offered
``s_txn_ready``            in      1             tapped stream: the consumer takes it (observed)
``s_txn_outcome``          in      1             0 complete, 1 abandoned
``s_txn_reason``           in      4             abandon reason: UNFRAMED (8) marks an abandoned
                                                  transfer that raises no class (verdict table);
                                                  no other code changes a verdict
``s_txn_dir``              in      1             0 read, 1 write
``s_txn_bank``             in      BA_W          bank
``s_txn_row``              in      ROW_W         row
``s_txn_row_flag``         in      2             resolution of the row: 0 UNKNOWN, 1 KNOWN, 2 CONFIG
``s_txn_col``              in      COL_W         column (first beat)
``s_txn_burst_len``        in      3             burst-length code, 1..4 = 2, 4, 8, 16 beats
``s_txn_burst_flag``       in      2             resolution of the burst length
``s_txn_issue_ts``         in      TS_W          producer's stamp of the column command
``s_txn_end_ts``           in      TS_W          producer's stamp of completion or abandonment
``cfg_apply``              in      1             one-cycle pulse: take the configuration inputs
``cfg_map``                in      1             address map: 0 row-bank-column, 1 bank-row-column
``cfg_enable``             in      S             stream enabled
``cfg_dir``                in      S             stream direction, 0 read, 1 write
``cfg_base``               in      S*ADDR_W      region base, linear beat address
``cfg_frame_len``          in      S*ADDR_W      frame (region) length in beats
``cfg_burst_len``          in      S*3           the stream's burst-length code, 1..4
``clear_sticky``           in      1             clears sticky flags, counters, first-error capture
``cfg_applied``            out     1             a configuration is in force (first check done)
``stream_active``          out     S             enabled and accepted by the check: judged
``stream_cfg_err``         out     S             enabled and refused by the check: not judged
``stream_known``           out     S             position known (anchored)
``stream_expect``          out     S*ADDR_W      expected next address; 0 while unknown
``stream_frames``          out     S*CNT_W       wraps counted since reset or apply, saturating
                                                 (every wrap, whole frame or not)
``stream_err``             out     S             sticky: a transfer error on the stream since the
                                                 last clear
``stream_err_addr``        out     S*ADDR_W      linear address of the stream's latest transfer error
                                                 since reset; 0 before the first
``err_pulse``              out     6             one-cycle pulse per error class (bit = class code)
``err_sticky``             out     6             sticky flag per error class
``config_count``           out     CNT_W         saturating count, class CONFIG
``jump_count``             out     CNT_W         saturating count, class JUMP
``short_frame_count``      out     CNT_W         saturating count, class SHORT_FRAME
``lost_count``             out     CNT_W         saturating count, class LOST
``burst_count``            out     CNT_W         saturating count, class BURST
``unplaced_count``         out     CNT_W         saturating count, class UNPLACED
``txn_count``              out     CNT_W         transfers taken by the tap, saturating
``claimed_count``          out     CNT_W         transfers claimed by a stream, saturating
``first_err_valid``        out     1             an error was captured since the last clear
``first_err_class``        out     3             its class code
``first_err_stream``       out     3             its stream
``first_err_addr``         out     ADDR_W        the transfer's linear address (CONFIG: the base)
``first_err_issue_ts``     out     TS_W          the transfer's ``issue_ts`` (CONFIG: 0)
``first_err_end_ts``       out     TS_W          the transfer's ``end_ts`` (CONFIG: 0)
=========================  ======  ============  ===================================================

The tapped stream is expected to follow the valid/ready rule (once
``s_txn_valid`` is high it stays high with every field unchanged until a
transfer). The bound tap checker asserts that a waiting offer keeps every
field while ``s_txn_valid`` stays high; it does not judge a withdrawn offer,
since the producer's own reset withdraws one and this block does not see that
reset. The verdicts look only at transfer cycles and do not depend on it.

Encodings
=========

The tapped fields use the monitor's encodings. All codes are named in
``rtl/dfs_defs.vh``.

==================  ==================================================================
set                 values
==================  ==================================================================
outcome             0 COMPLETE, 1 ABANDONED
direction           0 READ, 1 WRITE
resolution          0 UNKNOWN, 1 KNOWN, 2 CONFIG (3 unused)
burst-length code   1: 2 beats, 2: 4 beats, 3: 8 beats, 4: 16 beats; 0, 5, 6, 7 not a length
address map         0 ROW_BANK_COL, 1 BANK_ROW_COL
error class         0 CONFIG, 1 JUMP, 2 SHORT_FRAME, 3 LOST, 4 BURST, 5 UNPLACED
==================  ==================================================================

Linear beat address
===================

One column address is one beat. The address map concatenates the tapped
fields, most significant first:

==================  ======================================  =====================================
``cfg_map``         linear address (``ADDR_W`` bits)        a burst past the last column
==================  ======================================  =====================================
0 ROW_BANK_COL      ``{row, bank, col}``                    moves to the next bank, same row
1 BANK_ROW_COL      ``{bank, row, col}``                    moves to the next row, same bank
==================  ======================================  =====================================

A transfer is *placed* when its row flag is KNOWN (1); any other row flag
(UNKNOWN, or the unused CONFIG and 3) means it has no address. Its *burst is
known* when its burst flag is KNOWN or CONFIG and its code is 1 to 4; its
*beats* are then ``2**code``.

Configuration and cfg_apply
===========================

Per stream: ``cfg_enable``, ``cfg_dir``, ``cfg_base``, ``cfg_frame_len`` and
``cfg_burst_len``; globally ``cfg_map``. The region of stream *s* is the beat
addresses ``base <= a < end`` with ``end = base + frame_len`` computed in
``ADDR_W+1`` bits.

*Taking a configuration.* ``cfg_apply`` high in pin cycle *a* (with ``rst_n``
high at edge *a*):

=======  ===================================================================================
when     effect
=======  ===================================================================================
edge a   every configuration input is registered (map, enable, dir, base, end, burst code and
         each stream's own checks below); the check flag ``check_now`` is set
cycle    the *check cycle*: overlap of the registered regions; a CONFIG event if any enabled
a+1      stream fails
edge     ``stream_active`` = enabled and passing, ``stream_cfg_err`` = enabled and failing,
a+1      ``cfg_applied`` = 1; every stream's position restarts (unknown, expected 0) and its
         frame count is cleared; ``check_now`` falls unless ``cfg_apply`` was high again
cycle    all of that visible; the CONFIG pulse high if raised
a+2
=======  ===================================================================================

The consequence, and the rule a model follows: **a transfer on the pins in
cycle n is judged under the configuration of the latest apply on the pins in
a cycle <= n, against positions restarted by that apply.** The transfer on the
pins in cycle *a* itself is judged under the new configuration and is the
first that can anchor. The transfer on the pins in cycle *a-1* is judged under
the old one in cycle *a+1*; its errors are raised and counted (pulse in cycle
*a+2*, together with a CONFIG pulse), but its position and frame-count update
is overridden by the restart at edge *a+1*. Applies in consecutive cycles are
each taken; each restarts at the edge after it.

*Kept and restarted by an apply.*

=============================================  ==========================
state                                          on ``cfg_apply``
=============================================  ==========================
configuration registers, map                   replaced
``stream_active``, ``stream_cfg_err``          replaced by the check
positions, expected addresses, frame counts    restarted
``stream_err``, ``stream_err_addr``            kept
pulses, sticky flags, counters, first error    kept (a CONFIG event adds)
transfers in the pipeline                      kept (rule above)
=============================================  ==========================

*The check.* An enabled stream fails when any of these holds; a disabled stream
never fails and is not judged:

====  ==================================================================
C1    its burst-length code is not 1 to 4
C2    ``frame_len == 0``
C3    ``frame_len`` is not a multiple of its burst's beats
      (``frame_len[code-1:0] != 0``)
C4    ``base + frame_len > 2**ADDR_W`` (the region runs past the address space)
C5    its region overlaps another enabled stream's region, whatever the
      directions: both lengths non-zero and
      ``base_s < end_t && base_t < end_s``
====  ==================================================================

Both streams of an overlapping pair fail. A stream failing C1, C3 or C4 still
takes part in C5 with its region as configured; an empty region (C2) overlaps
nothing. A failing stream is flagged on
``stream_cfg_err`` and claims nothing: transfers in its region are not judged.
A CONFIG event is raised once per check cycle in which at least one enabled
stream fails; an apply with every stream disabled raises no CONFIG and claims
nothing (UNPLACED still counts transfers without an address).

Anchoring, the expected-next rule and wrap
==========================================

*Claim.* In S1 a placed transfer matches stream *s* when *s* is enabled, has
the transfer's direction and ``base_s <= addr < end_s`` (registers of the
configuration in force for the transfer). In S2 it is *claimed* by *s* when
*s* is also active. Active regions never overlap, so at most one stream claims
a transfer. A transfer that no stream claims is not judged (it counts only in
``txn_count``, and in UNPLACED if it has no address).

*Step.* ``step`` = the transfer's beats if its burst is known, else the
stream's beats. ``next = addr + step`` (``ADDR_W+1`` bits). The transfer
*wraps* when ``next >= end``; the new expected address is then ``base`` and
the frame count adds one (saturating), else it is ``next``.

*Verdict* of a transfer claimed by stream *s* with position ``(known, expect)``:

===========  =============================  ===============  =========================  ===========
outcome      position                       class raised     new position               frame count
===========  =============================  ===============  =========================  ===========
complete     unknown                        none (anchor)    known, wrap ? base : next  +1 on wrap
complete     known, ``addr == expect``      none             known, wrap ? base : next  +1 on wrap
complete     known, ``addr != expect``,     SHORT_FRAME      known, wrap ? base : next  +1 on wrap
             ``addr == base``
complete     known, otherwise               JUMP             known, wrap ? base : next  +1 on wrap
abandoned    known, ``addr == expect``      LOST             known, wrap ? base : next  +1 on wrap
abandoned    unknown, or ``addr !=          LOST             unchanged                  unchanged
             expect``
unframed     known, ``addr == expect``      none             known, wrap ? base : next  +1 on wrap
unframed     unknown, or ``addr !=          none             unchanged                  unchanged
             expect``
===========  =============================  ===============  =========================  ===========

*Unframed* is an abandoned transfer with reason UNFRAMED; *abandoned* is one
with any other reason. The monitor publishes UNFRAMED when it did not frame
the data (its mode unknown), so such a report says nothing of whether the
data came and is no evidence of a hole ("DDR Monitors", section 6). It moves
the position as an abandoned transfer does, and it still counts in
``txn_count`` and ``claimed_count``.

In addition, a claimed *complete* transfer whose burst is not known, or whose
code differs from the stream's, raises BURST (the anchor included). An
abandoned or unframed transfer is never judged for BURST.

So the position follows the transfer after a JUMP or SHORT_FRAME (a skipped
burst is one error, not two), and an abandoned transfer at the expected
address advances the position as if it had completed (one hole is one LOST,
and the next burst is in order).

``stream_frames`` counts wraps, not whole or clean frames: every transfer
that moves the position past the region's end adds one, whatever came before
it in the frame. So the partial frame after an anchor in mid-region (a late
attach, or the first transfer after an apply or an UNPLACED) counts at its
wrap, and so does a frame that held a JUMP, a LOST or a BURST, or whose wrap
is itself a JUMP or an abandoned or unframed transfer at the expected address.
A frame restarted early (SHORT_FRAME) never reaches the end and is not
counted.

*Unplaced.* A transfer taken by the tap whose row flag is not KNOWN, judged in
S2 with ``cfg_applied`` high, raises UNPLACED and is otherwise not judged. It
could belong to any active stream of its direction, so each such stream
(enabled with that direction in S1 and active in S2) loses its position: known
0, expected 0, frame count kept. The next transfer it claims anchors again.
Row flag unknown is never an error of the stream: no block invents a violation
from state it did not see.

One frame's walk (frame of 32 beats at base 0x100, burst 8 beats, write):

::

   pins   addr    position before       verdict        position after      frames
   ----   -----   -------------------   ------------   -----------------   ------
   t0     0x110   unknown               anchor         0x118               0
   t1     0x118   0x118                 in order       base 0x100 (wrap)   1
   t2     0x100   0x100                 in order       0x108               1
   t3     0x110   0x108                 JUMP           0x118               1
   t4     0x118   0x118  (abandoned)    LOST           base 0x100 (wrap)   2
   t5     0x108   0x100                 JUMP           0x110               2
   t6     0x100   0x110                 SHORT_FRAME    0x108               2

   region  0x100 ┌────────┬────────┬────────┬────────┐ 0x120 = end
                 │ +0x00  │ +0x08  │ +0x10  │ +0x18  │───► wraps to 0x100
                 └────────┴────────┴────────┴────────┘

Error classes
=============

All transfer classes are decided in S2 (cycle *n+2* for a transfer on the pins
in cycle *n*) and pulse in cycle *n+3*; CONFIG is decided in the check cycle
*a+1* and pulses in *a+2*.

==============  ====  ========================================================  ===============
class           code  raised when                                               counted in
==============  ====  ========================================================  ===============
CONFIG          0     check cycle with at least one enabled stream failing      config_count
                      C1 to C5
JUMP            1     claimed, complete, position known, ``addr != expect``,    jump_count
                      ``addr != base``
SHORT_FRAME     2     claimed, complete, position known, ``addr != expect``,    short_frame_count
                      ``addr == base``
LOST            3     claimed, abandoned, reason not UNFRAMED                   lost_count
BURST           4     claimed, complete, burst not known or code not the        burst_count
                      stream's
UNPLACED        5     row flag not KNOWN, ``cfg_applied`` high in S2            unplaced_count
==============  ====  ========================================================  ===============

At most one transfer is in S2 per cycle, so a transfer class is raised at most
once per cycle. Classes that can fire together in one cycle: JUMP or
SHORT_FRAME with BURST (one transfer), and CONFIG with the classes of the
transfer judged in the check cycle. UNPLACED is counted, not judged: it has a
pulse, a sticky flag and a counter but never enters the first-error capture
and never sets ``stream_err``.

Status
======

*Pulses, sticky flags, counters.* Per class ``k``: ``err_pulse[k]`` is high in
the cycle after each cycle in which the class was raised; ``err_sticky[k]``
holds it until cleared; the class counter adds one per such cycle. Every
counter (class counters, ``txn_count``, ``claimed_count``, ``stream_frames``)
saturates at ``2**CNT_W-1`` and never wraps. ``txn_count`` adds one per
transfer in S2 (every transfer the tap took and the pipeline kept);
``claimed_count`` adds one per cycle with a claim.

*Per stream.* A JUMP, SHORT_FRAME, LOST or BURST on stream *s* sets
``stream_err[s]`` and loads ``stream_err_addr[s]`` with the transfer's linear
address (the latest error wins; the address is kept by ``clear_sticky`` and by
an apply, cleared only by reset).

*First-error capture.* The first cycle after reset or a clear in which any
class other than UNPLACED is raised records ``first_err_valid`` and, for the
lowest class code raised in that cycle:

==============================  ==========================  ================================
class                           ``first_err_stream``        addr, issue_ts, end_ts
==============================  ==========================  ================================
CONFIG                          lowest failing stream       its base, 0, 0
JUMP, SHORT_FRAME, LOST, BURST  the claiming stream         the transfer's linear address and
                                                            tapped stamps
==============================  ==========================  ================================

Later errors do not change it. With ``first_err_valid`` low every
``first_err_*`` field is 0. ``first_err_valid`` equals the OR of
``err_sticky[4:0]``.

*clear_sticky* high in cycle *c* (sampled at edge *c*) clears every sticky
flag, every status counter (class counters, ``txn_count``,
``claimed_count``), the first-error capture and ``stream_err``, **and takes in
the events of S2 cycle c afresh**: a class raised in cycle *c* (by the transfer
on the pins in cycle *c-2*, or by a check) sets its sticky flag, counts 1 and
may be captured as the first error; a transfer in S2 counts 1 in
``txn_count``. The new event wins over the clear, so no error is lost: it is
visible on the pulse, the sticky flag and the counter from cycle *c+1*.
Pulses, positions, frame counts, ``stream_err_addr`` and the configuration are
not affected.

Units and their interfaces
==========================

==================  =================================================================
unit                owns
==================  =================================================================
dfs_tap             T registers of the transfer; address map, placed flag, burst
                    known flag, beats and unframed flag (combinational on the T
                    registers)
dfs_config          configuration registers, own checks at load, overlap check,
                    ``check_now``, ``active``, ``cfg_err``, ``applied``, CONFIG event
dfs_region_match    S1 region compare and the M registers; S2 claim, step, next,
                    wrap, at-base, unplaced event and drop mask
dfs_stream_tracker  one stream (instantiated ``STREAMS`` times): position, expected
                    address, frame count, verdict, ``stream_err``, error address
dfs_status          pulses, sticky flags, counters, first-error capture
==================  =================================================================

Unit ports (combinational outputs are marked *comb*, all others are flops):

*dfs_tap* ``#(BA_W, ROW_W, COL_W, TS_W, ADDR_W)``

=====================  ====  ===========  ==================================================
port                   dir   width        meaning
=====================  ====  ===========  ==================================================
``clk, rst_n``         in    1            clock, reset
``s_txn_*``            in    as top       the tapped stream (all fields)
``cfg_map``            in    1            map in force (from dfs_config, registered there)
``tap_valid``          out   1            T register: a transfer was taken at the last edge
``tap_outcome``        out   1            T register
``tap_unframed``       out   1            comb: outcome abandoned and reason UNFRAMED
``tap_dir``            out   1            T register
``tap_addr``           out   ADDR_W       comb: linear address by ``cfg_map``
``tap_placed``         out   1            comb: row flag KNOWN
``tap_burst_known``    out   1            comb: burst flag KNOWN or CONFIG and code 1..4
``tap_burst_len``      out   3            T register: the code
``tap_issue_ts``       out   TS_W         T register
``tap_end_ts``         out   TS_W         T register
=====================  ====  ===========  ==================================================

The T registers load every edge with ``rst_n`` high: ``tap_valid`` =
``s_txn_valid && s_txn_ready``, the fields whatever the handshake.

*dfs_config* ``#(STREAMS, ADDR_W)``

=====================  ====  =============  ================================================
port                   dir   width          meaning
=====================  ====  =============  ================================================
``clk, rst_n``         in    1
``cfg_apply``,         in    as top         configuration inputs
``cfg_map``, ...
``map``                out   1              registered map
``stream_enable``      out   S              registered
``stream_dir``         out   S              registered
``stream_base_flat``   out   S*ADDR_W       registered
``stream_end_flat``    out   S*(ADDR_W+1)   registered ``base + frame_len``
``stream_burst_flat``  out   S*3            registered codes
``check_now``          out   1              registered: this cycle is a check cycle
``active``             out   S              registered
``cfg_err``            out   S              registered
``applied``            out   1              registered
``config_evt``         out   1              comb: ``check_now`` and an enabled stream fails
``config_stream``      out   3              comb: lowest failing stream; 0 unless ``config_evt``
``config_base``        out   ADDR_W         comb: its registered base; 0 unless ``config_evt``
=====================  ====  =============  ================================================

*dfs_region_match* ``#(STREAMS, ADDR_W, TS_W)``

=====================  ====  =============  ================================================
port                   dir   width          meaning
=====================  ====  =============  ================================================
``clk, rst_n``         in    1
``tap_*``              in    as dfs_tap     S1 inputs
``stream_enable``,     in    as dfs_config  S1: region compare (enable, dir, base, end,
``stream_dir``,                             burst of the configuration in force)
``stream_base_flat``,
``stream_end_flat``,
``stream_burst_flat``
``active, applied``    in    S, 1           S2 gating
``match_valid``        out   1              M register: a transfer in S2
``match_addr``         out   ADDR_W         M register
``match_outcome``      out   1              M register
``match_unframed``     out   1              M register: ``tap_unframed``
``match_burst_ok``     out   1              M register: burst known and equal to the matched
                                            stream's code
``match_issue_ts``     out   TS_W           M register
``match_end_ts``       out   TS_W           M register
``claim``              out   S              comb: M valid, matched, placed, and active
``match_next``         out   ADDR_W         comb: ``wrap ? base : next`` of the matched stream
``match_wrap``         out   1              comb: ``next >= end``
``match_at_base``      out   1              comb: ``addr == base`` of the matched stream
``unplaced_evt``       out   1              comb: M valid, not placed, ``applied``
``unplaced_drop``      out   S              comb: ``unplaced_evt`` and, per stream, enabled
                                            with the transfer's direction in S1 and active
=====================  ====  =============  ================================================

The M registers also hold the match vector, the matched stream's base, end and
step and the placed flag (internal). With no match, base, end and step are 0.

*dfs_stream_tracker* ``#(ADDR_W, CNT_W)``, one per stream

=====================  ====  ===========  ==================================================
port                   dir   width        meaning
=====================  ====  ===========  ==================================================
``clk, rst_n``         in    1
``restart``            in    1            ``check_now``: position restarts at this edge
``clear_sticky``       in    1
``claim``              in    1            this stream's claim bit
``drop``               in    1            this stream's ``unplaced_drop`` bit
``match_addr``,        in    as region    S2 fields of the transfer
``match_outcome``,           match
``match_unframed``,
``match_burst_ok``,
``match_next``,
``match_wrap``,
``match_at_base``
``known``              out   1            position known
``expect_addr``        out   ADDR_W       expected next address (0 while unknown)
``frames``             out   CNT_W        wraps counted, saturating
``err_flag``           out   1            ``stream_err``
``err_addr``           out   ADDR_W       ``stream_err_addr``
``jump_evt``           out   1            comb
``short_evt``          out   1            comb
``lost_evt``           out   1            comb
``burst_evt``          out   1            comb
=====================  ====  ===========  ==================================================

Per edge, first that applies: reset; ``restart`` (known 0, expect 0, frames
0); ``claim`` (verdict table); ``drop`` (known 0, expect 0). ``err_flag`` and
``err_addr`` follow the events in every case but reset, ``err_flag`` with
``clear_sticky`` as in the status.

*dfs_status* ``#(STREAMS, ADDR_W, TS_W, CNT_W)``

=====================  ====  ===========  ==================================================
port                   dir   width        meaning
=====================  ====  ===========  ==================================================
``clk, rst_n``         in    1
``clear_sticky``       in    1
``config_evt``,        in    1, 3,        from dfs_config
``config_stream``,           ADDR_W
``config_base``
``claim``              in    S            from dfs_region_match
``jump_flat``,         in    S each       per-stream events of the trackers
``short_flat``,
``lost_flat``,
``burst_flat``
``unplaced_evt``       in    1
``match_valid``        in    1
``match_addr``,        in    ADDR_W,      the transfer in S2
``match_issue_ts``,          TS_W, TS_W
``match_end_ts``
``err_pulse`` ...      out   as top       every status output of the top
=====================  ====  ===========  ==================================================

What the block cannot see
=========================

It sees reports, not pins: a transaction the producer never published (an
overflow of the monitor's queue) is invisible here and shows, at most, as a
JUMP on the next burst. Nor does it see whether the data of an UNFRAMED
transfer came: the producer did not frame it, so it raises nothing. It has no
payload, so a burst written in order with wrong data passes (payload integrity belongs to another companion block). A
transfer whose row is unknown has no address: it is counted, and it costs the
streams of its direction their position rather than inventing a verdict. The
position of a stream before its anchor is unknown, never assumed.

Verification plan
=================

Benches are written from this specification; expected values come from a
reference model with its own region table and positions, never from the RTL.

Directed cases (top level, both parameter sets unless noted):

================================  ===========================================================
case                              shows
================================  ===========================================================
clean frames, four streams        two write and two read streams interleaved, several frames
                                  each, both address maps: no error, frame counts, wraps
skipped, repeated, step back      one JUMP each, position follows the transfer
frame restarted early             SHORT_FRAME, no frame counted
abandoned write in a region       LOST once; at the expected address the next burst is in
                                  order; elsewhere the position is unchanged
unframed transfers in a region    a walk of abandoned UNFRAMED transfers raises no LOST, no
                                  ``stream_err``, no first error and counts in ``txn_count``
                                  and ``claimed_count``; an abandon of another reason still
                                  gives LOST
wrong burst length                BURST for a wrong code, for burst flag UNKNOWN, on an anchor
rows flagged unknown              UNPLACED counted, streams of that direction lose position,
                                  re-anchor without error
overlapping regions               CONFIG, both streams flagged and not judged; C1 to C4 too
late attach mid-frame             reset released mid-frame, apply, anchor mid-frame, wrap
                                  counted, no false error
cfg_apply mid-run                 transfers on the pins in cycles a-1 and a around the apply:
                                  old and new configuration, restart, kept status
clear_sticky with a violation     clear in the cycle an error is decided: sticky set, count 1,
                                  captured; clear the cycle after: cleared
random with injected faults       fixed seeds, default and small set, reset in operation
rate and latency                  a transfer every cycle: transfers judged per clock (target
                                  1) and latency from transfer to pulse (3 cycles), printed
system case                       ``ddr_cmd_monitor`` driven from the command pins, its report
                                  port on the tap; frames written and read; one dropped
                                  write (missing data strobe) detected as LOST
system, consumer stalls           the same, a raster walk with bursts one every few cycles and
                                  the consumer holding ``m_txn_ready`` low for short spells:
                                  no JUMP, SHORT_FRAME or OVERFLOW
system, reset without mode pins   the monitor with ``cfg_valid`` low and its mode from a mode
                                  write, reset mid-walk, then a walk on a newly activated row
                                  reported UNFRAMED: no LOST
================================  ===========================================================

Cover points a bench must hit: every class raised; JUMP with BURST in one
cycle; CONFIG with a transfer class in one check cycle; each of C1 to C5;
anchor on a complete transfer; an abandoned transfer not anchoring; LOST at
the expected address and elsewhere; an unframed transfer at the expected
address and elsewhere, raising nothing; a wrap on every stream; a wrap by an
abandoned transfer; frame count and a class counter at saturation (``CNT_W=4``
in a unit bench); UNPLACED dropping a known position; both address maps with a
burst crossing a column boundary; transfers in consecutive cycles on one
stream; ``s_txn_valid`` high with ``s_txn_ready`` low (no transfer);
``clear_sticky`` in the same cycle as an error; applies in consecutive cycles;
reset in operation.
