=========================================
ddr_refresh_auditor: block specification
=========================================

.. contents::
   :local:
   :depth: 1

Purpose
=======

``ddr_refresh_auditor`` is a passive auditor beside a memory controller,
usable without ``ddr_cmd_monitor``. It taps the same command pins, decodes
them with the project's own truth table (the shared decoder
``dcm_cmd_decode``, see ``doc/ddr_cmd_monitor.rst``, "Command decode") and
keeps the controller's refresh debt: one refresh becomes due every refresh
interval, each REFRESH pays one. The debt may run up to a postponement limit
and down to a pull-in limit. The auditor flags a debt that is provably
overdue, a REFRESH that provably pulls in too far, a REFRESH while a bank is
provably open, and a setting it cannot judge. It drives nothing toward the
controller or the memory.

Refresh accounting is one of the reconstructions a monitor must keep, and it
interacts with bank state because refresh requires the banks closed ("DDR
Monitors", section 3). After a late attach the auditor knows neither the
debt nor the phase of the controller's interval timer; it keeps the least and
the greatest debt consistent with what it saw and reports only what holds at
both ends ("DDR Monitors", section 5). It counts refreshes and cannot tell
whether they worked ("DDR Monitors", section 9).

Block diagram
=============

::

   s_ddr_* ─► dra_cmd_in ──── dev_reset, cmd_ref, cmd_act ─┬──────────────────┬─────────────┐
              (dcm_cmd_decode:     │ cmd_act, cmd_pre,     │                  │             │
               S0 regs, truth      │ cmd_pall, cmd_bank    ▼                  ▼             │
               table)              ▼               dra_interval_timer ─tick─► dra_debt_bounds │
                             dra_bank_view                 ▲   ◄── waiting ─ lo, hi, exact,  │
                             open-bank view                │              waiting, overdue, │
                             bank_open_evt,                │              excess, lo_raw,   │
                             open_bank                     │              hi_raw            │
   cfg_apply, cfg_* ─► dra_config ── tracking, interval, limits, mode, new setting ─┘        │
                             │  applied, config_evt                           │             │
                             ▼                                                ▼             ▼
                         dra_status: time stamp, pulses, sticky flags, counters, refresh count,
                                     worst debt, first-error capture

Parameters
==========

==============  =======  ====================================================================
name            default  meaning and supported values
==============  =======  ====================================================================
``BANKS``       16       banks; a power of two from 2 to 16
``ROW_W``       16       address pins; 11 to 16 (``addr[10]`` selects PRECHARGE-ALL)
``INTERVAL_W``  16       width of the refresh-interval figure and of the interval timer;
                         14 to 24
``DEBT_W``      7        width of a debt value (two's complement); 7 to 12
``TS_W``        16       time-stamp width; 8 to 32
``CNT_W``       16       saturating counter width; 4 to 32
==============  =======  ====================================================================

Derived: ``BA_W = $clog2(BANKS)``. A debt value never leaves
``[-(4*8) - 1, 4*8 + 2]`` (largest limit 8, largest mode factor 4, below),
which 7 bits hold; the two ends of the ``DEBT_W`` range are kept for the
*unknown* markers of a bound ("After a report"). The design is built and tested at the defaults and at
``BANKS=4, INTERVAL_W=14, TS_W=8, CNT_W=4`` (the *small set*: counter
saturation and time-stamp wrap are reachable in a short run).

Top-level ports
===============

======================  ======  ==========  =============================================================
port                    dir     width       meaning
======================  ======  ==========  =============================================================
``clk``                 in      1           command clock
``rst_n``               in      1           block reset, synchronous, active low
``s_ddr_reset_n``       in      1           observed device reset pin, active low
``s_ddr_cs_n``          in      1           chip select, active low
``s_ddr_ras_n``         in      1           row strobe, active low
``s_ddr_cas_n``         in      1           column strobe, active low
``s_ddr_we_n``          in      1           write enable, active low
``s_ddr_ba``            in      BA_W        bank address
``s_ddr_addr``          in      ROW_W       address; ``addr[10]`` turns PRECHARGE into PRECHARGE-ALL
``cfg_apply``           in      1           one-cycle pulse: take the four ``cfg_*`` settings
``cfg_interval``        in      INTERVAL_W  refresh interval in 1x mode, in ``clk`` cycles
``cfg_fgr_mode``        in      2           fine-granularity mode: 0 1x, 1 2x, 2 4x, 3 reserved
``cfg_postpone_limit``  in      4           postponement limit in 1x refreshes; 0 to 8
``cfg_pullin_limit``    in      4           pull-in limit in 1x refreshes; 0 to 8
``clear_sticky``        in      1           clears sticky flags, counters, worst debt, first error
``debt_valid``          out     1           the debt is tracked: an apply with a valid setting is in force
``debt_lo``             out     DEBT_W      least debt (signed), counted on the auditor's timer; the
                                            most negative value when no least debt is known
``debt_hi``             out     DEBT_W      greatest debt (signed), counted on the auditor's timer; the
                                            most positive value when no greatest debt is known
``debt_exact``          out     1           ``debt_valid`` and ``debt_lo == debt_hi``
``debt_waiting``        out     1           the debt is not yet owed: a device reset was seen and no
                                            REFRESH or ACTIVATE since ("Start of service")
``worst_debt``          out     DEBT_W      largest least debt (signed) since the last clear or reset, in
                                            refreshes of the mode in force
``refresh_count``       out     CNT_W       saturating count of REFRESH commands since the last clear
``cfg_applied``         out     1           an apply has been taken since reset
``cfg_bad``             out     1           the setting in force cannot be judged (CONFIG)
``bank_open``           out     BANKS       per bank: provably OPEN in the open-bank view
``bank_unknown``        out     BANKS       per bank: UNKNOWN in the open-bank view
``err_pulse``           out     4           one-cycle pulse per error class (bit = class code)
``err_sticky``          out     4           sticky flag per error class
``overdue_count``       out     CNT_W       saturating count, class OVERDUE
``excess_count``        out     CNT_W       saturating count, class EXCESS
``bank_open_count``     out     CNT_W       saturating count, class BANK_OPEN
``config_count``        out     CNT_W       saturating count, class CONFIG
``first_err_valid``     out     1           an error was captured since the last clear
``first_err_class``     out     2           its class
``first_err_bank``      out     BA_W        its bank (BANK_OPEN: the lowest OPEN bank; else 0)
``first_err_lo``        out     DEBT_W      ``lo_raw`` of its cycle (signed; 0 if not tracking)
``first_err_hi``        out     DEBT_W      ``hi_raw`` of its cycle (signed; 0 if not tracking)
``first_err_ts``        out     TS_W        its stamp
======================  ======  ==========  =============================================================

Every output is driven directly by a flop. Signed values are two's
complement in ``DEBT_W`` bits.

Encodings
=========

=================  =====================================================================
set                values
=================  =====================================================================
error class        0 OVERDUE, 1 EXCESS, 2 BANK_OPEN, 3 CONFIG
fine granularity   0 1x (factor 1, shift 0), 1 2x (factor 2, shift 1), 2 4x (factor 4,
                   shift 2), 3 reserved
bank view state    0 UNKNOWN, 1 CLOSED, 2 OPEN (as the monitor's bank states)
command kind       the decoder's: 0 DESELECT, 1 NOP, 2 ACTIVATE, 3 READ, 4 WRITE,
                   5 PRECHARGE, 6 PRECHARGE_ALL, 7 REFRESH, 8 MODE_WRITE, 9 RESERVED
=================  =====================================================================

The block's own codes live in ``rtl/dra_defs.vh``, which includes the
monitor's ``rtl/dcm_defs.vh`` for the command kinds and bank states.

Clock, reset, stages and latency
================================

One clock ``clk`` (100 MHz target); every input is synchronous to it. The
configuration inputs are quasi-static: only the values sampled at a
``cfg_apply`` edge matter.

*Pin cycle.* "On the pins in cycle n" means held during cycle n and sampled at
the edge that ends it.

*Stages.* S0: ``dcm_cmd_decode`` registers every ``s_ddr_*`` pin at every
edge, reset or not. S1: the command is decoded, the timer tick, the debt
bounds, the judgements and the status are computed, and every register lands
at the edge that ends S1. ``cfg_apply`` and ``clear_sticky`` are not staged:
they act at the edge at which they are sampled, which is the end of the S1
cycle of the command on the pins one cycle earlier.

=========  =======================================================================
cycle      what happens to a command on the pins in cycle n
=========  =======================================================================
n          on the pins; sampled into S0 at the edge that ends n
n+1        S1: decode, tick, bounds, judgements; a ``cfg_apply`` or ``clear_sticky``
           high in n+1 acts at this same edge
n+2        ``debt_*``, ``worst_debt``, ``refresh_count``, ``bank_open``,
           ``bank_unknown``, ``err_pulse``, ``err_sticky``, the counters and
           ``first_err_*`` show it
=========  =======================================================================

So a REFRESH on the pins in cycle n that breaks a rule has its pulse high in
cycle n+2, and one command is judged every clock, back to back, each seeing
the state left by the one before it. There is no back-pressure and nothing to
drop.

A ``cfg_apply`` high in cycle a: ``cfg_applied``, ``cfg_bad``,
``debt_valid`` and the restarted bounds show in a+1; the command on the pins
in cycle a is the first judged with the new setting; a CONFIG pulse is high
in a+1.

*Block reset* ``rst_n``: synchronous, active low. At every edge with ``rst_n``
low:

=====================  ==============================================================
register group         value after the edge
=====================  ==============================================================
configuration          ``cfg_applied`` 0, ``cfg_bad`` 0, tracking (``debt_valid``) 0;
                       shift, interval and limit registers 0
interval timer         0
debt bounds            ``debt_lo`` 0, ``debt_hi`` 0, ``debt_exact`` 0, ``debt_waiting`` 0
open-bank view         every bank UNKNOWN (``bank_unknown`` all ones, ``bank_open`` 0)
status                 pulses, sticky flags, the four class counters and
                       ``refresh_count`` 0; ``worst_debt`` = NONE (below); first-error
                       capture invalid with every field 0; time stamp 0
S0 (decoder)           not reset: rewritten at every edge
=====================  ==============================================================

``rst_n`` wins over ``cfg_apply`` and ``clear_sticky`` at the same edge.
Releasing ``rst_n`` in the middle of traffic is the late attach: the first pin
cycle acted on is the one sampled at the last edge with ``rst_n`` low, and its
S1 cycle has stamp 0. Every output after reset is 0 except ``bank_unknown``
(all ones) and ``worst_debt`` (NONE).

*Time stamp.* ``ts`` is the block's own ``TS_W``-bit cycle counter: 0 at
every edge with ``rst_n`` low, +1 (wrapping) at every other edge. An event is
stamped with the value ``ts`` holds during its S1 cycle.

*Device reset.* The S0-registered ``s_ddr_reset_n`` low is a device reset
cycle: the decoder reports DESELECT, so no command acts. Its effects on the
timer, the bounds and the bank view, and the wait for the start of service
that follows it, are in the sections below.

Command decode
==============

The decoder and its truth table are the monitor's. The auditor uses five
kinds: ACTIVATE (bank ``ba``), PRECHARGE (bank ``ba``), PRECHARGE_ALL,
REFRESH, and everything else as no effect (DESELECT, NOP, READ, WRITE,
MODE_WRITE, RESERVED). ``cmd_ref``, ``cmd_act``, ``cmd_pre``, ``cmd_pall``
below are "the S1 command is of that kind".

Configuration and cfg_apply
===========================

At an edge with ``cfg_apply`` high (and ``rst_n`` high) the block takes the
four settings. A setting is *valid* when all of these hold, else it is a
CONFIG error:

* ``cfg_fgr_mode`` is 0, 1 or 2;
* ``cfg_postpone_limit <= 8`` and ``cfg_pullin_limit <= 8``;
* the effective interval ``T = cfg_interval >> shift`` is at least 1;
* in 2x and 4x, ``cfg_interval`` is a multiple of the factor (its low
  ``shift`` bits are 0), so that ``T`` is the mode's interval exactly.

A truncated ``T`` would run ahead of the controller's interval by the
remainder every interval: a legal controller would in time read as OVERDUE,
a setting the auditor cannot judge exactly.

With factor ``F = 1 << shift``, ``P = cfg_postpone_limit * F`` and
``I = cfg_pullin_limit * F`` are the limits in refreshes of the mode. The
block registers, from the new setting: ``T - 1`` (the timer reload), the shift,
``lim_hi = P + 1`` and ``lim_lo = -I``; and ``cfg_applied = 1``,
``cfg_bad = !valid``, tracking ``= valid``. Before the first apply after reset
nothing is judged, no class is raised and the debt is not tracked. With an
invalid setting in force OVERDUE and EXCESS are not judged and the debt is not
tracked; BANK_OPEN is judged from the first apply on, valid or not (it needs
no figure).

What an apply keeps and restarts:

=============================  ===============================================================
state                          at the apply edge
=============================  ===============================================================
interval timer                 restarted: 0, so the first S1 cycle after the apply ticks
debt bounds                    rescaled to the new mode and widened for the new timer phase
                               if the debt was tracked and the new setting is valid; the full
                               range if it was not tracked; 0 if the new setting is invalid
                               or the debt is waiting ("Debt bounds", apply rows)
waiting for service            kept ("Start of service")
``worst_debt``                 kept; rescaled to the new mode where the factor changes
                               ("Worst debt")
open-bank view                 kept
counters, sticky flags,        kept; this cycle's events are raised as usual, judged with
first error, refresh count     the setting in force before the edge
=============================  ===============================================================

The command of the S1 cycle that ends at the apply edge (on the pins in the
cycle before the pulse) is judged with the old setting; its REFRESH or tick
enters the bounds before they are rescaled, so nothing it did is lost.

The refresh obligation
======================

*Debt* is refreshes due minus refreshes paid. It is positive when the
controller postpones and negative when it pulls in. A legal controller keeps
its debt ``D`` in ``[-I, P]`` at all times, in refreshes of the mode in force;
a debt of ``P + 1`` is one refresh overdue, ``-I - 1`` one refresh pulled in
too far. Fine granularity divides the interval by the factor and multiplies
both limits by it (2x: every ``T/2`` cycles, limits ``2P`` and ``2I``).

*The auditor's timer.* ``dra_interval_timer`` counts down from ``T - 1`` to 0;
a cycle in which it is 0 is a *tick*: a refresh becomes due on the auditor's
count. It is held at 0 while the debt is not tracked, in a device reset cycle,
while the debt is waiting for the start of service (below) and at an apply
edge, so the first S1 cycle after any of these that is tracked and not waiting
ticks.

====================================================  ==============================
S1 cycle (first row that applies)                     timer at the end of the cycle
====================================================  ==============================
``rst_n`` low at the edge                             0
device reset, ``cfg_apply``, waiting, not tracking    0
timer is 0                                            ``T - 1``
otherwise                                             timer - 1
====================================================  ==============================

``tick = tracking && !dev_reset && !waiting && (timer == 0)``, with
``tracking``, ``waiting`` and ``T`` the registered values in force during the
cycle. With ``T = 1`` every tracked cycle in service ticks.

*The controller's timer phase.* The controller runs its own interval timer
with the same period and an unknown, fixed phase. The auditor counts its debt
``A`` on its own ticks. It pairs each of its ticks with the controller's first
tick at or after it (at most ``T - 1`` cycles later); between the two, ``A``
counts one refresh the controller does not yet owe. So for every legal
controller, at every cycle,

    ``D <= A <= D + 1``, hence ``A`` lies in ``[-I, P + 1]``.

After a device reset the pairing starts at the start of service (next
section), where the auditor's timer starts with the controller's phase
unknown, as at an apply. After a late attach or an apply the pairing holds by
choice of the starting bounds ("Debt bounds"), which already span every
phase. The bounds ``debt_lo`` and
``debt_hi`` are bounds on ``A``: the controller's own debt lies in
``[debt_lo - 1, debt_hi]``. So:

* OVERDUE needs ``lo - 1 > P``: the least debt the controller can have is
  above the postponement limit, whatever its phase;
* EXCESS needs ``hi < -I`` after a REFRESH: even the greatest debt is below
  the pull-in limit.

A violation shorter than the phase uncertainty is not provable and is not
reported: a controller whose debt is ``P + 1`` only until its next REFRESH,
within one interval, looks the same as a legal one whose timer lags by that
much.

Start of service
================

After a device reset the controller initialises the device before it serves
it (on DDR3 hundreds of microseconds, many refresh intervals: mode writes,
calibration, no row opened) and owes no refresh until then. The auditor
takes the first REFRESH or ACTIVATE after the release as the *start of
service*: neither is issued to a device that is still initialising, and
either shows it in use. From the device reset to that command the debt is
*waiting*: not yet owed, exactly 0. The bounds stay ``(0, 0)``, the timer is
held at 0, there is no tick, and neither OVERDUE nor EXCESS can fire.

=============================  ==========================================
S1 cycle (first row)           ``waiting`` after the edge
=============================  ==========================================
``rst_n`` low                  0 (late attach: the device is taken as in
                               service)
device reset                   1
REFRESH or ACTIVATE            0
otherwise                      kept (an apply keeps it)
=============================  ==========================================

``waiting`` follows the device whether or not the debt is tracked: a device
reset before the first apply still makes the first valid apply keep the debt
at 0 and waiting. ``debt_waiting`` shows it from the cycle after the edge.

*The rule the auditor relies on.* The controller's interval timer is running
by its first REFRESH or ACTIVATE after the release, and started at most one
interval before it. So at that command the controller owes 0 refreshes, or 1
if its timer has already ticked: the debt is exact up to the timer phase,
which the auditor does not see.

*The start-of-service cycle* (an S1 cycle with ``waiting`` registered high
and a REFRESH or ACTIVATE, while tracked) takes the debt as ``[0, 1]`` before
its command, moves it by the command (a REFRESH pays one against 0, as
usual: ``[-1, 0]``), narrows it to the legal debts ``[-I, P]`` and keeps it
as a range of the controller's debt, as an apply does. The timer restarts at
0, so the next cycle ticks and the bounds become one more at both ends,
counted on the auditor's timer ("Debt bounds", steps 6 and 7). With both
limits above 0 an ACTIVATE leaves ``(1, 2)`` after that tick and a REFRESH
``(0, 1)``: one value wider than an exact debt, as after an apply with the
same setting. Nothing is provable in that cycle: the greatest debt after it
is at least 0.

Debt bounds
===========

State: ``lo`` and ``hi`` (signed ``DEBT_W``), ``debt_lo`` and ``debt_hi``,
and ``waiting`` ("Start of service"). Either bound may be *unknown* ("After a
report"), never both; an unknown ``lo`` is held as ``-2**(DEBT_W-1)`` and an
unknown ``hi`` as ``2**(DEBT_W-1) - 1``, values a known bound never takes.
The marker of an unknown ``lo`` is the worst debt's NONE, so a cycle with
``lo`` unknown adds nothing to the worst debt, at a clear too ("Worst
debt"). ``start`` is the start-of-service cycle:
``tracking && waiting && (cmd_ref || cmd_act)``.
In each S1 cycle, with the registered values in force:

1. ``delta = tick - cmd_ref`` (one of -1, 0, +1; a tick and a REFRESH in the
   same cycle cancel).
2. ``lo_raw = lo + delta``, ``hi_raw = hi + delta + start`` if tracking, else
   both 0 (``start`` adds the one refresh the controller's timer may already
   have counted; there is no tick while waiting). An unknown bound stays
   unknown: its raw value is its marker.
3. ``overdue = tracking && lo known && (lo_raw > lim_hi)`` (that is
   ``lo_raw >= P + 2``).
4. ``excess = tracking && cmd_ref && hi known && (hi_raw < lim_lo)`` (that is
   ``hi_raw <= -I - 1``).
5. The judged bounds ``(lo_j, hi_j)``:

   ==============  ===============================================================
   case            ``(lo_j, hi_j)``
   ==============  ===============================================================
   ``overdue``     ``(lim_hi, unknown)``: after the report ("After a report")
   ``excess``      ``(unknown, lim_lo)``: after the report
   otherwise       ``(max(lo_raw, lim_lo), min(hi_raw, lim_hi))``: narrowed; an
                   unknown bound stays unknown
   ==============  ===============================================================

6. The controller's debt range at the end of the cycle, ``(c_lo, c_hi)``:
   ``(lo_j, min(hi_j, lim_hi - 1))`` in the start-of-service cycle (already a
   range of the controller's debt, narrowed to ``P``), else
   ``(lo_j - 1, hi_j)`` (its debt lies one below the auditor's count at
   most); an unknown bound stays unknown. Both bounds are known in a
   start-of-service cycle, since the wait began with a device reset.

7. The bounds at the end of the cycle, first row that applies:

   ==============================================  ====================================================
   S1 cycle                                        ``(lo, hi)`` after the edge
   ==============================================  ====================================================
   ``rst_n`` low                                   ``(0, 0)``
   device reset                                    ``(0, 0)``: waiting, not yet owed
   ``cfg_apply``, new setting invalid              ``(0, 0)``, not tracked
   ``cfg_apply``, valid, waiting after the edge    ``(0, 0)``: still not owed, in any mode
   ``cfg_apply``, valid, not tracking before       ``(-I', P')``: the full range of the new setting
   ``cfg_apply``, valid, tracking before           ``rescale(c_lo, c_hi)`` (below); an unknown bound
                                                   becomes the new limit, ``-I'`` or ``P'``
   start of service                                ``(c_lo, c_hi)``; the timer restarts, so the next
                                                   cycle ticks
   tracking                                        ``(lo_j, hi_j)``
   otherwise                                       ``(0, 0)``
   ==============================================  ====================================================

   ``P'``, ``I'``, ``F'`` are the new setting's limits and factor. Every
   row but the last-but-one leaves both bounds known; in the ``tracking``
   row a bound is unknown after the edge if it was before or if step 5 made
   it so.
   ``debt_exact`` is registered as ``tracking' && (lo' == hi')`` on the new
   values, both known; it is 1 while a tracked debt waits at ``(0, 0)``.

*Narrowing.* A bound that would leave ``[lim_lo, lim_hi]`` without the other
one leaving it implies a violation that did not provably happen; the
auditor assumes the controller legal unless proven otherwise, and brings the
bound back to the limit. Narrowing is how the bounds close after a late
attach: a run of ticks without REFRESH raises ``lo`` while ``hi`` stays at
``lim_hi``; a run of REFRESHes lowers ``hi`` while ``lo`` stays at ``lim_lo``.

*What a report after narrowing proves.* Narrowing takes the controller as
legal wherever a violation is not provable. So a report made after the
bounds have narrowed proves that a violation happened since the attach (no
controller within its limits throughout fits the pins; the violation may
already hold at the attach), and its class, cycle and captured bounds assume
no earlier, unprovable violation: a controller that broke a limit before,
without proof, can explain the same pins with another violation. A report
on bounds that have not narrowed since the attach or device reset holds for
every controller that fits the pins. A violation that the auditor has
reported is never such an earlier one: the report drops the narrowing it
disproved (below), so what follows is judged without it.

*After a report.* A report proves that the controller broke the crossed
limit, so the narrowing that held the other bound at its limit, which took
the controller as legal, no longer stands. That bound becomes *unknown*: no
greatest debt after an OVERDUE, no least debt after an EXCESS. The crossed
bound is set to the limit: still a bound on every debt that fits the pins,
since the proved debt lies beyond it, so the next interval judges afresh. A
controller that keeps skipping refreshes is reported once per interval (each
tick raises ``lo`` from ``lim_hi`` to ``lim_hi + 1`` again); one that keeps
pulling in is reported at every further REFRESH. A controller that then pays
back, or lets run out, the debt it was reported for is never reported as the
other class: that class is not judged while its bound is unknown. The bound
is known again only at an anchor: a device reset (the debt waits at 0), an
apply (the bound becomes the new setting's limit, the apply taking the
controller as legal, as at a late attach) or a block reset. A system that
has handled a report re-arms the other class by applying the setting
again.

*Rescale at an apply.* From ``D`` in ``[c_lo, c_hi]``, with
``s = shift' - shift``:

* ``s >= 0``: ``lo_s = c_lo * 2**s``, ``hi_s = c_hi * 2**s``;
* ``s < 0``: ``lo_s = floor(c_lo / 2**-s)``,
  ``hi_s = ceil(c_hi / 2**-s)``;
* ``lo = clamp(lo_s, -I', P')``, ``hi = clamp(hi_s, -I', P')``.

The result is a range of the controller's debt in the new mode. The timer
restarts at 0, so the next cycle ticks and the bounds become ``A`` on the new
timer, one wider at the top than before: the new phase is unknown. An apply
with the same setting therefore widens an exact debt to two values. The
intermediate values need ``DEBT_W + 2`` bits.

*The full range.* After a late attach (the first valid apply after reset,
or the first after an invalid one, unless the debt is waiting) the bounds
are ``(-I', P')``, every legal
debt, and the next cycle's tick makes them ``(-I' + 1, P' + 1)``. No phase
assumption is needed: the pairing of the first tick is chosen to match.

*Exact debt.* A device reset makes the debt exact up to the timer phase: it
is exactly 0 while waiting, and the start of service leaves two values,
``(x, x + 1)``, the one refresh the controller's timer may already have
counted (one value where a limit narrows it: a REFRESH with pull-in limit 0,
an ACTIVATE with postponement limit 0). From then on both bounds move
together: a tick or a REFRESH moves both, narrowing at a limit makes them
one; a report makes one of them unknown, and an apply widens them again.
A late attach becomes exact only by narrowing.

Invariants: ``lo <= hi`` always (a marker included); at most one bound
unknown; while tracking, a known ``lo`` and a known ``hi`` lie in
``[lim_lo, lim_hi]`` (at an apply or start-of-service edge
``-I' <= lo <= hi <= P'``, both known); while not tracking or while waiting
``lo = hi = 0``, both known.

Worked example: late attach
===========================

1x mode, interval ``T = 4``, postponement and pull-in limits 2 (``P = I =
2``: ``lim_hi = 3``, ``lim_lo = -2``). The block reset is released in the
middle of traffic and the first apply is high in cycle 0. Times are S1
cycles; the bounds in a row show from the next cycle on.

::

   S1 cycle    0     1     2     3     4     5     6     7     8     9    10    11    12    13
   apply       A
   tick              T                       T                       T                       T
   REFRESH                 R     R     R           R     R     R           R     R
   lo_raw      0    -1    -2    -3    -3    -1    -2    -3    -3    -1    -2    -3     u     u
   hi_raw      0     3     2     1     0     1     0    -1    -2    -1    -2    -3    -2    -1
   lo after   -2    -1    -2    -2n   -2n   -1    -2    -2n   -2n   -1    -2     u     u     u
   hi after    2     3     2     1     0     1     0    -1    -2    -1    -2    -2c   -2    -1
   exact       .     .     .     .     .     .     .     .     x     x     x     .     .     .
   error                                                                       EXCESS
                                                               (pulse high in cycle 12)

   n = narrowed to the limit, c = set to the limit after the report,
   u = unknown (debt_lo reads -64 at DEBT_W = 7)

* Cycle 0: the apply, the debt not yet tracked: the full range ``(-2, 2)``.
* Cycle 1: the first tick; ``hi_raw = 3`` is ``lim_hi``, nothing to narrow;
  the controller's debt is anywhere in ``[-2, 3]`` on ``A``.
* Cycles 2 to 4: three REFRESHes. ``lo_raw`` would fall below ``-2``: a
  controller there would have pulled in too far, which is not provable while
  ``hi`` is still high, so ``lo`` narrows to ``-2``. ``hi`` comes down by one
  per REFRESH.
* Cycles 5 to 8: a tick and three more REFRESHes; after cycle 8 both bounds
  are ``-2``: six REFRESHes in two intervals leave only a fully pulled-in
  controller. The debt is exact without any device reset.
* Cycle 9: tick, ``(-1, -1)``. Cycle 10: REFRESH, ``(-2, -2)``.
* Cycle 11: REFRESH, ``hi_raw = -3 < -2``: EXCESS in S1 cycle 11, pulse in
  cycle 12, first-error capture ``lo = hi = -3``, stamp of cycle 11. ``hi``
  is set to ``-2``; ``lo`` becomes unknown, since it was held at ``-2`` only
  by narrowing, which the report has disproved. Cycle 13's tick makes ``hi``
  ``-1``. However the controller goes on, OVERDUE is not judged until the
  next apply or device reset.

Had the auditor taken the debt as 0 at attach, it would have reported EXCESS
at the fifth REFRESH (cycle 7), a violation that a controller attached at
debt 2 never made. The range reports only the one of cycle 11, which every
controller consistent with the pins and within its limits until then has
made: the debt it already had at attach shows up only once the bounds have
narrowed. It proves a violation since the attach, not its class: a
controller attached at debt 3, already overdue, fits the same pins with no
EXCESS (its debt is ``-2`` after cycle 11).

The same arithmetic with ticks only: after a late attach with ``P = I = 2``
the bounds are ``(-1, 3)`` after the first tick; each further tick raises
``lo`` by one while ``hi`` stays at 3; the fifth tick after the first makes
``lo_raw = 4 > 3``: OVERDUE, ``lo`` set to 3 and ``hi`` unknown, and again
at every following tick without a REFRESH. However many REFRESHes follow,
no EXCESS is reported until the next apply or device reset.

After a device reset the same controller is exact up to its timer phase: the
bounds stay ``(0, 0)`` through its initialisation, however many intervals it
takes; its first ACTIVATE starts the service and the next cycle's tick makes
them ``(1, 2)``. With no REFRESH the second tick makes them ``(2, 3)``, the
third ``(3, 3)`` (``hi`` narrowed; no error: a controller at its limit whose
timer lags), and OVERDUE fires at the fourth, leaving ``(3, unknown)``. A
controller that then pays back its whole debt with back-to-back REFRESHes
brings ``lo`` down to ``-2`` and is not reported EXCESS: with ``hi``
unknown, nothing on the pins proves that it went below the pull-in limit.

Open-bank view
==============

Per bank a state UNKNOWN, CLOSED or OPEN (no row is kept). Update at the end
of each S1 cycle, first row that applies:

==============================  ==========================================================
S1 cycle                        effect
==============================  ==========================================================
``rst_n`` low                   every bank UNKNOWN (late attach: nothing seen)
device reset                    every bank CLOSED (the device closes every bank)
ACTIVATE b                      b OPEN (also if it was OPEN: it stays open)
PRECHARGE b                     b CLOSED
PRECHARGE_ALL                   every bank CLOSED
REFRESH                         every OPEN bank becomes UNKNOWN (what the device did with a
                                refresh to an open bank is undefined); CLOSED and UNKNOWN
                                banks unchanged
any other command               unchanged
==============================  ==========================================================

An apply keeps the view. ``bank_open[b]`` and ``bank_unknown[b]`` show bank
b's state from the cycle after the edge.

``bank_open_evt = applied && cmd_ref && (some bank OPEN)``, on the view at the
start of the cycle (``applied`` = ``cfg_applied`` registered). A REFRESH with
banks UNKNOWN and none OPEN is not judged. A REFRESH with a bank OPEN still
pays one refresh of debt and counts in ``refresh_count``: the auditor cannot
see whether the device performed it. ``open_bank`` is the
lowest-numbered OPEN bank (0 when none).

Error classes and status
========================

==========  ===========  =====================================================  ===================
code        class        raised in an S1 cycle when                             first_err_bank
==========  ===========  =====================================================  ===================
0           OVERDUE      ``overdue`` (a tick, no REFRESH, ``lo_raw > lim_hi``)  0
1           EXCESS       ``excess`` (a REFRESH, ``hi_raw < lim_lo``)            0
2           BANK_OPEN    ``bank_open_evt``                                      ``open_bank``
3           CONFIG       ``cfg_apply`` high with an invalid setting             0
==========  ===========  =====================================================  ===================

OVERDUE needs a tick without a REFRESH and EXCESS a REFRESH without a tick, so
they never coincide. EXCESS and BANK_OPEN can (one REFRESH), and CONFIG can
coincide with any of the others (the apply edge judges the old setting).

Per class *k*: ``err_pulse[k]`` is high in the cycle after each S1 cycle in
which the class was raised; ``err_sticky[k]`` holds it until cleared; the
counter adds one per such cycle and stops at ``2**CNT_W-1`` (it never wraps).
``refresh_count`` adds one per S1 cycle with a REFRESH, tracked or not, and
stops at ``2**CNT_W-1``.

*Worst debt.* ``worst_debt`` is the largest ``lo_raw`` of a tracked S1 cycle
since the last reset or clear, in refreshes of the mode in force; a reported
OVERDUE shows as ``lim_hi + 1``. An apply keeps it. NONE, its value when
nothing has been seen, is ``-2**(DEBT_W-1)`` (the most negative value; a
known ``lo_raw`` is never below ``-33``, and an unknown one is NONE itself). Update at the edge in two steps:

1. First row that applies: ``rst_n`` low: NONE; ``clear_sticky``:
   ``lo_raw`` if tracked, else NONE; tracked and ``lo_raw > worst_debt``:
   ``lo_raw``; otherwise unchanged. ``lo_raw`` is judged with the setting
   in force before the edge, so it is in the units of its shift.
2. At a ``cfg_apply`` edge (``rst_n`` high), a value other than NONE is
   rescaled from the shift in force to the new setting's shift ``shift'``
   (valid or not; 0 for the reserved mode), with the rule the bounds use
   for the greatest debt, which never rounds down: with
   ``s = shift' - shift``, ``w * 2**s`` for ``s >= 0`` and
   ``ceil(w / 2**-s)`` for ``s < 0``; then saturated to ``[-33, 34]``, the
   range of a debt value. NONE stays NONE; with ``s = 0`` the value is
   unchanged.

For example a worst debt of 10 in 1x (an OVERDUE reported with the limit 8)
reads 34 after an apply to 4x (40, saturated), and a worst debt of 5 in 4x
reads 2 after an apply to 1x.

*First-error capture.* The first S1 cycle with any class raised after reset
or a clear sets ``first_err_valid`` and records the class (the lowest code
raised in that cycle), ``first_err_bank`` by the table, ``lo_raw`` and
``hi_raw`` of that cycle (0 and 0 when not tracked; an unknown bound's
marker) and the cycle's stamp.
Later errors do not change it. While ``first_err_valid`` is low the other
fields are 0.

*clear_sticky.* High at an edge, it clears every sticky flag, the four class
counters, ``refresh_count``, ``worst_debt`` and the first-error capture, and
takes in the events of that same S1 cycle afresh: a class raised in that
cycle sets its sticky flag, counts 1 and may be captured as the first error;
a REFRESH in it counts 1; a tracked ``lo_raw`` becomes the worst debt. The
event of the clearing cycle wins over the clear, and nothing is lost. Pulses,
the bounds, the timer, the view and the configuration are not affected. In
pin terms: a clear high in cycle m keeps the events of the command on the pins
in cycle m-1 (and of an apply high in cycle m) and clears those of earlier
ones.

What the auditor cannot see
===========================

Following "DDR Monitors", section 9: whether a refresh worked, any refresh
the device performs on its own (self refresh is not in the command subset),
and the controller's timer phase. After a late attach the debt is known only
as a range until it narrows; a controller that never goes near either limit
may keep a wide range for ever, and the auditor then reports nothing, which is
the specified behaviour. A violation shorter than one interval of phase
uncertainty is not provable. A missed command (a glitch on the pins) changes
the debt by one for ever; a later device reset makes it exact again.

When the controller's service starts is not on the pins either: the auditor
takes the first REFRESH or ACTIVATE after a device reset and relies on the
rule of "Start of service". A controller that starts its interval timer more
than one interval before that command and postpones across the gap carries
more debt than the auditor counts (an OVERDUE shows late, and a later full
pull-in can read as EXCESS); one that starts it after that command carries
less (a later full postponement can read as OVERDUE). A controller that never
issues a REFRESH or ACTIVATE after a release is never judged for debt.

Units and their interfaces
==========================

All S1 outputs below are combinational on the S0 registers and the
registered state, unless marked registered.

``dra_cmd_in`` (``BA_W``, ``ROW_W``): wraps ``dcm_cmd_decode`` (its strobe
inputs held low: this block taps no data strobes).

=====================  ===  ==========  ================================================
port                   dir  width       meaning
=====================  ===  ==========  ================================================
``clk``                in   1
``s_ddr_*``            in               the seven command pins, as at the top
``dev_reset``          out  1           S0 ``s_ddr_reset_n`` low
``cmd_bank``           out  BA_W        S0 ``ba``
``cmd_act``            out  1           kind ACTIVATE
``cmd_pre``            out  1           kind PRECHARGE
``cmd_pall``           out  1           kind PRECHARGE_ALL
``cmd_ref``            out  1           kind REFRESH
=====================  ===  ==========  ================================================

``dra_config`` (``INTERVAL_W``, ``DEBT_W``):

========================  ===  ==========  ==============================================
port                      dir  width       meaning
========================  ===  ==========  ==============================================
``clk``, ``rst_n``        in   1
``cfg_apply``, ``cfg_*``  in               the top-level settings
``new_valid``             out  1           the pins' setting is valid
``new_shift``             out  2           its shift (0 for the reserved mode)
``new_d_hi``              out  DEBT_W      its ``P'`` (signed)
``new_d_lo``              out  DEBT_W      its ``-I'`` (signed)
``config_evt``            out  1           ``cfg_apply && !new_valid``
``applied``               out  1           registered ``cfg_applied``
``tracking``              out  1           registered: the setting in force is valid
``cfg_bad``               out  1           registered
``cur_shift``             out  2           registered shift in force
``cur_interval_m1``       out  INTERVAL_W  registered ``T - 1``
``cur_lim_hi``            out  DEBT_W      registered ``P + 1``
``cur_lim_lo``            out  DEBT_W      registered ``-I``
========================  ===  ==========  ==============================================

At an apply all registered values are loaded from the pins, valid or not
(with an invalid setting they are not used). ``new_d_hi``, ``new_d_lo`` and
``cur_interval_m1`` for an invalid setting are whatever the formulas give.

``dra_interval_timer`` (``INTERVAL_W``): in ``clk``, ``rst_n``,
``tracking``, ``dev_reset``, ``waiting``, ``cfg_apply``, ``cur_interval_m1``;
out ``tick`` (S1).

``dra_debt_bounds`` (``DEBT_W``): in ``clk``, ``rst_n``, ``tracking``,
``dev_reset``, ``tick``, ``cmd_ref``, ``cmd_act``, ``cfg_apply``,
``new_valid``, ``new_shift``, ``new_d_hi``, ``new_d_lo``, ``cur_shift``,
``cur_lim_hi``, ``cur_lim_lo``; out ``debt_lo``, ``debt_hi``, ``debt_exact``,
``waiting`` (registered), ``lo_raw``, ``hi_raw``, ``overdue_evt``,
``excess_evt`` (S1). It owns the waiting flag.

``dra_bank_view`` (``BANKS``): in ``clk``, ``rst_n``, ``dev_reset``,
``applied``, ``cmd_act``, ``cmd_pre``, ``cmd_pall``, ``cmd_ref``,
``cmd_bank``; out ``bank_open``, ``bank_unknown`` (registered, ``BANKS``
bits), ``bank_open_evt``, ``open_bank`` (S1, ``BA_W`` bits).

``dra_status`` (``BA_W``, ``DEBT_W``, ``TS_W``, ``CNT_W``): in ``clk``,
``rst_n``, ``clear_sticky``, ``cfg_apply``, ``tracking``, ``cur_shift``,
``new_shift``, ``cmd_ref``,
``overdue_evt``, ``excess_evt``, ``bank_open_evt``, ``config_evt``,
``open_bank``, ``lo_raw``, ``hi_raw``; out (registered) ``err_pulse``,
``err_sticky``, ``overdue_count``, ``excess_count``, ``bank_open_count``,
``config_count``, ``refresh_count``, ``worst_debt``, ``first_err_valid``,
``first_err_class``, ``first_err_bank``, ``first_err_lo``, ``first_err_hi``,
``first_err_ts``. It owns the time stamp.

The top ``ddr_refresh_auditor`` only instantiates and wires: ``debt_valid``
is ``tracking``, ``debt_waiting`` is ``waiting``, ``cfg_applied`` is
``applied``.

Verification plan
=================

Directed cases (each at the default and the small set where it applies):

==================================  ===========================================================
case                                shows
==================================  ===========================================================
at the postponement limit           after a device reset and an ACTIVATE, no REFRESH until
                                    ``lo`` is ``lim_hi`` (``P + 1``), then REFRESHes: no error
one refresh beyond                  the same, one more tick without a REFRESH: OVERDUE at that
                                    tick, pulse two cycles after the pins; again one interval
                                    later if still no REFRESH
pull-in to the limit                after a device reset and an ACTIVATE, REFRESHes until
                                    ``hi`` is ``lim_lo``: no error
one beyond                          one more REFRESH: EXCESS; again at every further one
each fine-granularity mode          1x, 2x, 4x: interval ``cfg_interval >> shift``, limits
                                    times the factor, both errors at the scaled figures
REFRESH with a bank open            ACTIVATE b, REFRESH: BANK_OPEN, ``first_err_bank`` b, b
                                    UNKNOWN afterwards
REFRESH with banks UNKNOWN          after a late attach, REFRESH before any PRECHARGE_ALL:
                                    no error; after PRECHARGE_ALL and ACTIVATE: BANK_OPEN
late attach, narrowing              the worked example: EXCESS only after the bounds narrow;
                                    its OVERDUE mirror
recovery after a report             after a device reset, OVERDUE for several intervals, then
                                    the debt paid back with back-to-back REFRESHes: no EXCESS;
                                    EXCESS by a run of REFRESHes, then no REFRESH until the
                                    debt is back at 0: no OVERDUE; the unknown bound known
                                    again after an apply
device reset and start of service   a late attach with a wide range, then a device reset and
                                    an initialisation of many intervals (NOP, DESELECT,
                                    MODE_WRITE, PRECHARGE_ALL): ``(0, 0)``, ``debt_waiting``
                                    and no error throughout; the first ACTIVATE: ``(1, 2)``
                                    one cycle after it, the first REFRESH: ``(0, 1)``; an apply
                                    during the wait keeps it; a device reset before the first
                                    apply keeps the first apply at ``(0, 0)``
mode change by cfg_apply            1x to 2x and 4x to 1x mid-run: rescale with floor and
                                    ceil, widening, new timer period, new limits; the worst
                                    debt kept and rescaled, saturating at 34 from 1x to 4x
invalid settings                    mode 3, each limit 9, ``cfg_interval`` 0,
                                    ``cfg_interval < 4`` at 4x, an odd ``cfg_interval`` at 2x
                                    and one not a multiple of 4 at 4x (each remainder 1 to
                                    3): CONFIG, not tracked, then a valid apply restarts from
                                    the full range
clear_sticky in a violation cycle   sticky 1, count 1, first error captured from that cycle
long legal traffic                  random legal controller behaviour (any phase, any debt in
                                    range): zero errors
injected violations                 random traffic with overdue, excess and open-bank faults
                                    at fixed seeds: every error matches the reference model
commands judged per clock           a command every cycle: one judged per clock, measured
latency                             pins to pulse 2 cycles, measured
reset in operation                  ``rst_n`` and device reset mid-traffic, random initial state
==================================  ===========================================================

Cover points a bench must hit:

* each class raised; OVERDUE at two consecutive ticks; EXCESS at two
  consecutive REFRESHes; EXCESS and BANK_OPEN in one cycle (capture priority);
  CONFIG in the same cycle as OVERDUE or EXCESS;
* ``lo`` narrowed; ``hi`` narrowed; exact reached by narrowing; ``lo``
  unknown and ``hi`` unknown; a tick and a REFRESH with a bound unknown; an
  apply with a bound unknown; a wait of
  more than ``P + I + 2`` intervals; the start of service by a REFRESH and by
  an ACTIVATE, each at both limits 0; an apply while waiting, tracked and not
  tracked; a start of service in an apply cycle;
* a tick and a REFRESH in the same cycle; ``T = 1``; ``lim_lo = 0`` and
  ``lim_hi = 1`` (both limits 0);
* each mode tracked; every ordered pair of modes across an apply; a rescale
  that clamps; an apply in a device reset cycle; an apply while not tracking;
  a worst debt rescaled up, rescaled down with rounding up, saturated, and
  kept as NONE; an apply together with ``clear_sticky``;
* each invalid-setting reason, the interval remainder at 2x and at 4x among
  them;
* every bank-view transition (UNKNOWN, CLOSED, OPEN to each reachable state);
  REFRESH with UNKNOWN banks only;
* ``clear_sticky`` with and without an event in the same cycle; every counter
  saturated (small set); the time stamp wrapping (small set).
