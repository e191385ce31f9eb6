======================================
ddr_cmd_spacing: block specification
======================================

.. contents::
   :local:
   :depth: 1

Purpose
=======

``ddr_cmd_spacing`` is a passive checker beside a memory controller, usable
without ``ddr_cmd_monitor``. It taps the same command pins, decodes them with
the project's own truth table (the shared decoder ``dcm_cmd_decode``, see
``doc/ddr_cmd_monitor.rst``, "Command decode") and judges the spacing between
commands, in clock cycles, against fifteen configured figures. A command that
comes too early after another is reported on a violation stream, with per-rule
pulses, sticky flags, saturating counters, a first-violation capture and, per
rule, the smallest spacing seen (the controller's margin). It drives nothing
toward the controller or the memory.

Timing history is one of the reconstructions a monitor must keep ("DDR
Monitors", section 3). As for bank state, history the block did not see is
UNKNOWN and never judged ("DDR Monitors", section 5).

Block diagram
=============

::

   s_ddr_* ─► dcs_cmd_in ─── kind, bank, command flags ──┬────────────────┬──────────┐
              (dcm_cmd_decode:                           ▼                ▼          │
               S0 regs, truth table)               dcs_bank_ages    dcs_global_ages  │
                                                   ages of the      global ages,     │
                                                   command's bank   four ACTIVATEs   │
                                                         │                │          │
   cfg_apply, cfg_* ─► dcs_config ─ judge_en, figures ──►└──► dcs_rule_compare ◄──────┘
                                                                  │ S2 registers: observed and broken
                                                                  │ masks, spacings, kind, bank, stamp
                                                   ┌──────────────┴───────────────┐
                                                   ▼                              ▼
                                            dcs_viol_fifo ──── overflow ───► dcs_status
                                                   │                          pulses, sticky flags,
                                                   ▼                          counters, first error,
                                               m_viol_*                       smallest spacing, stamp

Parameters
==========

==============  =======  =========================================================
name            default  meaning and supported values
==============  =======  =========================================================
``BANKS``       16       banks; a power of two from 2 to 16
``ROW_W``       16       address pins; 11 to 16 (``addr[10]`` selects PRECHARGE-ALL)
``TS_W``        16       time-stamp width; 8 to 32
``CNT_W``       16       saturating counter width; 4 to 32
``FIG_W``       8        width of a timing figure, of an age and of a spacing; 8 to 16
``VIOL_DEPTH``  4        entries of the violation FIFO; 2 to 16
==============  =======  =========================================================

Derived: ``BA_W = $clog2(BANKS)``, ``OCC_W = $clog2(VIOL_DEPTH+1)``,
``AGE_MAX = 2**FIG_W - 1`` (255 at the default), ``RULES = 15``,
``CLASSES = 16``. The design is built and tested at the defaults and at
``BANKS=8, VIOL_DEPTH=2`` (the *small set*).

Top-level ports
===============

=====================  ======  ===============  ==================================================
port                   dir     width            meaning
=====================  ======  ===============  ==================================================
``clk``                in      1                command clock
``rst_n``              in      1                block reset, synchronous, active low
``s_ddr_reset_n``      in      1                observed device reset pin, active low
``s_ddr_cs_n``         in      1                chip select, active low
``s_ddr_ras_n``        in      1                row strobe, active low
``s_ddr_cas_n``        in      1                column strobe, active low
``s_ddr_we_n``         in      1                write enable, active low
``s_ddr_ba``           in      BA_W             bank address
``s_ddr_addr``         in      ROW_W            address; ``addr[10]`` turns PRECHARGE into PRECHARGE-ALL
``cfg_apply``          in      1                one-cycle pulse: take ``cfg_rule_en`` and ``cfg_figures``
``cfg_rule_en``        in      RULES            enable bit per rule (bit = rule code)
``cfg_figures``        in      RULES*FIG_W      figure of rule *k* at ``[k*FIG_W +: FIG_W]``, in cycles
``clear_sticky``       in      1                clears sticky flags, counters, first error, smallest spacings
``m_viol_valid``       out     1                a violation record is on ``m_viol_*``
``m_viol_ready``       in      1                the consumer takes the record at this edge
``m_viol_rules``       out     RULES            every rule the command broke (bit = rule code)
``m_viol_kind``        out     4                the command's kind (decoder encoding, below)
``m_viol_bank``        out     BA_W             the bank of the record (rules below)
``m_viol_spacing``     out     FIG_W            observed spacing of the lowest rule broken
``m_viol_ts``          out     TS_W             stamp of the command's S1 cycle
``viol_occupancy``     out     OCC_W            records held in the FIFO
``err_pulse``          out     CLASSES          one-cycle pulse per error class (bit = class code)
``err_sticky``         out     CLASSES          sticky flag per error class
``err_count``          out     CLASSES*CNT_W    saturating count of class *k* at ``[k*CNT_W +: CNT_W]``
``cmd_count``          out     CNT_W            saturating count of commands acted on (not DESELECT, NOP)
``first_err_valid``    out     1                an error was captured since the last clear
``first_err_class``    out     4                its class
``first_err_bank``     out     BA_W             its bank (the record's bank)
``first_err_spacing``  out     FIG_W            its observed spacing (the record's spacing)
``first_err_ts``       out     TS_W             its stamp
``min_spacing``        out     RULES*FIG_W      smallest spacing of rule *k* since the last clear, at ``[k*FIG_W +: FIG_W]``
``cfg_applied``        out     1                a configuration has been applied since reset
``cfg_err``            out     RULES            rule enabled with a figure of 0 in the applied configuration
=====================  ======  ===============  ==================================================

Every output is driven directly by a flop.

Clock, reset, stages and latency
================================

One clock ``clk`` (100 MHz target); every input is synchronous to it. The
configuration inputs are quasi-static: they may change at any time, and only
the values sampled at a ``cfg_apply`` edge matter.

*Pin cycle.* "On the pins in cycle n" means held during cycle n and sampled at
the edge that ends it.

*Spacing.* Two commands on the pins in cycles p1 < p2 are ``p2 - p1`` apart.
A rule with figure F is *met* when the spacing is at least F and *broken* when
it is less than F. "Broken by one cycle" is a spacing of F-1.

*Stages.* S0: ``dcm_cmd_decode`` registers every ``s_ddr_*`` pin at every edge,
reset or not. S1: the command is decoded, its ages are looked up and every rule
is compared in parallel; the ages are updated and the results registered at the
end of the cycle. The S1 results are registered once more (S2, the one
pipeline stage after the input registers, so that the age lookup and compare
have a cycle of their own): in S2 the status unit and the FIFO take them, and
their registers change at the end of S2.

=========  =============================================================================
cycle      what happens to a command on the pins in cycle n
=========  =============================================================================
n          on the pins; sampled into S0 at the edge that ends n
n+1        S1: decode, age lookup, the fifteen compares; ages updated at the end of n+1
n+2        S2: pulses, sticky flags, counters, first error, smallest spacing and the
           FIFO push are decided; registered at the end of n+2
n+3        ``err_pulse``, ``err_sticky``, ``err_count``, ``cmd_count``, ``first_err_*``,
           ``min_spacing``, ``viol_occupancy`` show it; ``m_viol_valid`` is high with its
           record when the FIFO held no other record (also if one left at that edge)
=========  =============================================================================

So the latency from a command on the pins to ``m_viol_valid`` is 3 cycles with
an empty FIFO, and one command is judged every clock: a command in every pin
cycle, back to back, each seeing the ages left by the one before it.

*Block reset* ``rst_n``: synchronous, active low. At every edge with ``rst_n``
low:

=====================  ===========================================================
register group         value after the edge
=====================  ===========================================================
ages (bank, global)    every age 0 and *not witnessed*; last-ACTIVATE, last-READ and
                       last-WRITE banks 0
configuration          ``cfg_applied`` 0, every enable 0, every figure 0, ``cfg_err`` 0
S2 registers           empty: no command, masks 0, fields 0
FIFO                   empty; every entry 0; ``m_viol_valid`` 0, every ``m_viol_*`` 0,
                       ``viol_occupancy`` 0
status                 pulses, sticky flags, counters, ``cmd_count`` 0; first-error capture
                       invalid with every field 0; every ``min_spacing`` = ``AGE_MAX``;
                       time stamp 0
S0 (decoder)           not reset: rewritten at every edge
=====================  ===========================================================

Releasing ``rst_n`` in the middle of traffic is the late attach: the first pin
cycle the block acts on is the one sampled at the last edge with ``rst_n`` low,
and that command's S1 cycle has stamp 0. ``rst_n`` wins over ``cfg_apply`` and
``clear_sticky`` at the same edge.

*Time stamp.* ``ts`` is the block's own ``TS_W``-bit cycle counter: 0 at every
edge with ``rst_n`` low, +1 (wrapping) at every other edge. A command is
stamped with the value ``ts`` holds during its S1 cycle.

Command decode
==============

The decoder and its truth table are the monitor's (``doc/ddr_cmd_monitor.rst``,
"Command decode"); while the S0 ``s_ddr_reset_n`` is low every cycle decodes as
DESELECT. Kind codes, as on ``m_viol_kind``:

====  ==============  ==================================================
code  kind            role here
====  ==============  ==================================================
0     DESELECT        no command
1     NOP             no command
2     ACTIVATE        bank ``ba``
3     READ            bank ``ba``; a column command
4     WRITE           bank ``ba``; a column command
5     PRECHARGE       bank ``ba``
6     PRECHARGE_ALL   a PRECHARGE of every bank
7     REFRESH         all banks
8     MODE_WRITE      any register ``ba``
9     RESERVED        a command for RFC, MOD and XPR; it ages nothing
====  ==============  ==================================================

*A command* below is any kind but DESELECT and NOP (RESERVED included).

The rules
=========

Every rule compares one age (below) with its figure. *Bank* scope uses the
age of the command's bank ``ba``; *any* and *all* use a global age.

====  ====  ==============================  ======================================  =======  ===============================================
code  rule  from (the age)                  to (the command judged)                 scope    spacing compared with the figure
====  ====  ==============================  ======================================  =======  ===============================================
0     RCD   ACTIVATE                        READ, WRITE                             bank     age of the bank's last ACTIVATE
1     RP    PRECHARGE, PRECHARGE_ALL        ACTIVATE                                bank     age of the bank's last PRECHARGE (PRECHARGE_ALL
                                                                                             counts as a PRECHARGE of every bank)
2     RAS   ACTIVATE                        PRECHARGE; PRECHARGE_ALL                bank     PRECHARGE: age of the bank's last ACTIVATE;
                                                                                             PRECHARGE_ALL: age of the last ACTIVATE to any bank
3     RC    ACTIVATE                        ACTIVATE                                bank     age of the bank's last ACTIVATE
4     RRD   ACTIVATE                        ACTIVATE                                other    age of the last ACTIVATE to any other bank
5     FAW   four ACTIVATEs                  ACTIVATE                                any      age of the fourth most recent ACTIVATE
6     CCD   READ, WRITE                     READ, WRITE                             any      age of the last column command
7     RTW   READ                            WRITE                                   any      age of the last READ
8     WTR   WRITE                           READ                                    any      age of the last WRITE
9     WR    WRITE                           PRECHARGE; PRECHARGE_ALL                bank     PRECHARGE: age of the bank's last WRITE;
                                                                                             PRECHARGE_ALL: age of the last WRITE to any bank
10    RTP   READ                            PRECHARGE; PRECHARGE_ALL                bank     PRECHARGE: age of the bank's last READ;
                                                                                             PRECHARGE_ALL: age of the last READ to any bank
11    RFC   REFRESH                         any command                             all      age of the last REFRESH
12    MRD   MODE_WRITE                      MODE_WRITE                              all      age of the last MODE_WRITE
13    MOD   MODE_WRITE                      any command but MODE_WRITE              all      age of the last MODE_WRITE
14    XPR   device reset released           any command                             all      cycles since the release (0 allowed)
====  ====  ==============================  ======================================  =======  ===============================================

*The command's cycle* is its pin cycle, for both ends of every pair. For XPR
the "from" cycle is the first pin cycle with ``s_ddr_reset_n`` high after one
with it low (the release); a command in that same pin cycle has spacing 0.

PRECHARGE_ALL against every bank's history is the same as against the last
ACTIVATE, WRITE or READ to any bank: that one is the nearest, so it gives the
smallest spacing of all banks, and it is witnessed whenever any bank's is.

XPR judges every command inside the figure after a release, not only the
first: all of them are early, and the first has the smallest spacing.

One command may break several rules; its record carries them all in one mask.

Ages and what is witnessed
==========================

An *age* is the spacing, in cycles, from the last event of its kind to a
command in the current S1 cycle: 1 if that event was the command of the
previous S1 cycle. Ages count up by one per cycle and stop at ``AGE_MAX``, the
largest figure a rule can take, so a saturated age still decides every rule
exactly ("long ago"). Each age has a *witnessed* bit.

===========================  ==========================================================
age                          kept
===========================  ==========================================================
per bank (``BANKS`` each)    since the bank's last ACTIVATE, PRECHARGE (PRECHARGE_ALL
                             included), READ, WRITE
global                       since the last column command, READ, WRITE, REFRESH,
                             MODE_WRITE; since the device reset release (XPR)
ACTIVATE history             ages of the last four ACTIVATEs to any bank (the newest is
                             the last ACTIVATE), the bank of the last ACTIVATE, and the
                             age of the last ACTIVATE to a bank other than that one
banks                        the bank of the last READ and of the last WRITE
===========================  ==========================================================

RRD for an ACTIVATE to bank b uses the last ACTIVATE's age when its bank is not
b, else the age of the last ACTIVATE to another bank.

Update at the end of each S1 cycle, first row that applies:

==========================  ==============================================================
S1 cycle                    effect on the ages
==========================  ==============================================================
``rst_n`` low at the edge   every age 0, not witnessed (table above)
device reset (S0            every command age ``AGE_MAX``, witnessed: the device keeps no
``s_ddr_reset_n`` low)      history across its reset; the XPR age 0, witnessed; the three
                            last-banks 0. Nothing is decoded, so nothing is judged.
otherwise                   each age of an event of this cycle's command becomes 1 and
                            witnessed; every other age +1, stopping at ``AGE_MAX``, its
                            witnessed bit unchanged
==========================  ==============================================================

Events: ACTIVATE b sets b's ACTIVATE age and pushes the ACTIVATE history. With
``h0`` (the last ACTIVATE) to ``h3`` the four history ages before the edge and
``+1`` the saturating step, the history after the edge is ``(1, h0+1, h1+1,
h2+1)`` with the witnessed bits moving along (the newest witnessed, ``h3``
dropped); the other-bank age becomes ``h0+1`` with ``h0``'s witnessed bit if
the last bank differs from b, else its own ``+1``; the last bank becomes b.
Without an ACTIVATE every history age and the other-bank age step ``+1`` and
the last bank holds. PRECHARGE b sets b's PRECHARGE age;
PRECHARGE_ALL sets every bank's. READ b sets b's READ age, the global READ and
column ages and the last-READ bank; WRITE likewise. REFRESH and MODE_WRITE set
their global ages. RESERVED, DESELECT and NOP set none.

*Late attach.* After ``rst_n`` nothing is witnessed. An age that is not
witnessed is only a lower bound on the true spacing (the event may have come
before the attach), so a rule whose age is not witnessed is not judged and its
spacing is not recorded. An age becomes witnessed only by observing its event
(or a device reset); it never defaults. Before four ACTIVATEs have been seen
FAW is not judged; an ACTIVATE to the last-activated bank before an ACTIVATE
to another bank has been seen is not judged for RRD. The first witnessed pair
of every rule is judged.

Configuration and cfg_apply
===========================

``cfg_rule_en`` and ``cfg_figures`` are taken into the block's configuration
registers at an edge with ``cfg_apply`` high. A command on the pins in the
cycle of the ``cfg_apply`` pulse or later is judged with the new values;
``cfg_applied`` and ``cfg_err`` change in the cycle after the pulse.

Rule *k* is *judged* when ``cfg_applied`` is 1, its enable bit is 1 and its
figure is not 0. Before the first apply after reset nothing is judged.

An enabled rule with a figure of 0 is a nonsensical setting: ``cfg_err[k]`` is
1 from the apply that set it, and the rule is not judged. A disabled rule is
never flagged. A figure of 1 is legal and is met by every pair but one: a
command in the release cycle of a device reset has an XPR spacing of 0 (the
release and the command share a pin cycle), so an XPR figure of 1 breaks it.
Every other age is at least 1.

An apply restarts nothing. It keeps every age and witnessed bit (the history
is a fact of the bus, not of the figures), the S2 registers, the FIFO, the
counters, sticky flags, first-error capture and smallest spacings. Pairs whose
first command came before the apply are judged with the new figures.

Judgement and the violation record
==================================

For the command in S1 and rule *k*:

* ``observed[k]``: the command is a "to" command of rule *k* and the rule's
  age is witnessed; ``spacing[k]`` is that age.
* ``broken[k] = observed[k] && judged(k) && spacing[k] < figure[k]``.

A command with any ``broken`` bit makes one violation record:

============  ==================================================================
field         value
============  ==================================================================
rules         the ``broken`` mask
kind          the command's kind
bank          ``ba`` of the command; for PRECHARGE_ALL whose lowest broken rule
              is RAS, WR or RTP, the bank of the last ACTIVATE, WRITE or READ
              respectively (the bank whose history it broke)
spacing       ``spacing`` of the lowest rule broken
ts            the command's stamp
============  ==================================================================

Violation FIFO and stream
=========================

``VIOL_DEPTH`` entries in flops; entry 0 drives the ``m_viol_*`` outputs
directly. At every edge not in reset, in this order:

1. if ``m_viol_valid && m_viol_ready`` (a transfer), every entry moves down
   by one and the top one becomes empty;
2. a record from this S2 cycle is written into the lowest empty entry; if
   none is empty (the FIFO held ``VIOL_DEPTH`` records and none left at this
   edge) the record is dropped and the OVERFLOW class is raised in this S2
   cycle.

Empty entries hold 0, so while ``m_viol_valid`` is low every ``m_viol_*``
field is 0. While ``m_viol_valid && !m_viol_ready`` every ``m_viol_*`` output
holds. ``viol_occupancy`` is the number of records held. Overflow is never
silent: pulse, sticky flag and counter of class 15.

Error classes and status
========================

==========  ===============  ===============================================================
code        class            raised in an S2 cycle when
==========  ===============  ===============================================================
0 to 14     the rule's name  the command broke that rule (``broken[k]``)
15          OVERFLOW         a record is dropped (FIFO full, no transfer at that edge)
==========  ===============  ===============================================================

Per class *k*: ``err_pulse[k]`` is high in the cycle after each S2 cycle in
which the class was raised; ``err_sticky[k]`` holds it until cleared; the
counter adds one per such cycle and stops at ``2**CNT_W-1``. ``cmd_count``
adds one per S2 cycle holding a command (any kind but DESELECT and NOP, judged
or not) and stops at ``2**CNT_W-1``.

*Smallest spacing.* For every rule with ``observed[k]`` in an S2 cycle,
``min_spacing[k]`` becomes the smaller of itself and ``spacing[k]``, whether
the rule is enabled, judged or broken: it is the controller's margin. After
reset or a clear it is ``AGE_MAX`` ("nothing closer than ``AGE_MAX`` seen").

*First-error capture.* The first S2 cycle with any class raised after reset
or a clear sets ``first_err_valid`` and records the class (the lowest code
raised in that cycle), and the bank, spacing and stamp of that cycle's
record. A dropped record always broke a rule, so OVERFLOW is never the
lowest class raised, and the capture always names a rule. Later errors do not
change it. While ``first_err_valid`` is low the other fields are 0.

*clear_sticky.* High at an edge, it clears every sticky flag, every counter,
``cmd_count``, the first-error capture and every ``min_spacing``, and takes
in the S2 events of that same cycle afresh: a class raised in that cycle sets
its sticky flag, counts 1 and may be captured as the first error; a command in
it counts 1 in ``cmd_count``; an observed spacing becomes the new smallest.
The clear wins over what was held, the event of the clearing cycle wins over
the clear, and nothing is lost. Pulses, the FIFO, the ages and the
configuration are not affected. In pin terms: a clear high in cycle m keeps
the events of the command on the pins in cycle m-2 and clears those of earlier
commands.

Turning device figures into command figures
===========================================

Every figure is a command-to-command spacing in cycles of ``clk``. The
integrator folds latencies and data cycles into it. With ``tCK`` the clock
period, ``n(t) = ceil(t / tCK)``, ``RL`` and ``WL`` the read and write
latencies (column command on the pins to first data on the pins, as in the
monitor's mode register), ``D`` the data cycles of a burst (burst length / 2)
and each device minimum in clocks where the device gives one:

======  ========================================================================
rule    figure
======  ========================================================================
RCD     ``n(tRCD)``, less the additive latency if column commands are posted
RP      ``n(tRP)``; for PRECHARGE_ALL on devices with a longer all-bank time,
        use the larger
RAS     ``n(tRAS)``
RC      ``n(tRC)``
RRD     ``max(nRRD, n(tRRD))``
FAW     ``n(tFAW)``
CCD     ``max(nCCD, D)``: the next burst may not start before this one's data ends
RTW     ``RL + D + turnaround - WL``: the read's data off the bus, the bus turned
        round (often 2 cycles), then the write's data
WTR     ``WL + D + max(nWTR, n(tWTR))``: from the write's last data to the read
WR      ``WL + D + n(tWR)``: write recovery counts from the last data
RTP     ``max(nRTP, n(tRTP))``, plus the additive latency if any
RFC     ``n(tRFC)``
MRD     ``nMRD``
MOD     ``max(nMOD, n(tMOD))``
XPR     ``max(5, n(tRFC + 10 ns))`` or the device's own figure
======  ========================================================================

A figure above ``AGE_MAX`` cannot be set; a wider ``FIG_W`` takes it. A rule
with no matching device constraint is left disabled.

Units and their interfaces
==========================

====================  ===================================================================
unit                  owns
====================  ===================================================================
dcs_cmd_in            the shared decoder ``dcm_cmd_decode`` (S0 registers, truth table),
                      with its data strobes unused; the command flags below
dcs_bank_ages         per bank the ACTIVATE, PRECHARGE, READ and WRITE ages and their
                      witnessed bits; their lookup by the command's bank
dcs_global_ages       column, READ, WRITE, REFRESH, MODE_WRITE and XPR ages; the
                      ACTIVATE history (four ages, last bank, other-bank age) and the
                      RRD and FAW ages of the command; last-READ and last-WRITE banks
dcs_config            configuration registers, ``cfg_applied``, ``cfg_err``, the judged mask
dcs_rule_compare      ``observed``, ``spacing``, ``broken``, the record's bank and spacing;
                      the S2 registers
dcs_viol_fifo         the FIFO, ``m_viol_*``, ``viol_occupancy``, the overflow event
dcs_status            time stamp, pulses, sticky flags, counters, ``cmd_count``,
                      first-error capture, smallest spacings
====================  ===================================================================

Signals between units (S1 combinational unless marked registered):

=============================  ====================  ==========================================
signal                         from -> to            meaning
=============================  ====================  ==========================================
``dev_reset``                  cmd_in -> ages        S0 ``s_ddr_reset_n`` low
``cmd_kind``, ``cmd_bank``     cmd_in -> ages,       decoded kind and ``ba``
                               compare
``cmd_any``, ``cmd_act``,      cmd_in -> ages,       a command; ACTIVATE; READ; WRITE;
``cmd_rd``, ``cmd_wr``,        compare               PRECHARGE (one bank); PRECHARGE_ALL;
``cmd_pre``, ``cmd_pall``,                           REFRESH; MODE_WRITE
``cmd_ref``, ``cmd_mrw``
``bank_*_age``, ``_wit``       bank_ages -> compare  ages of ``cmd_bank`` (act, pre, rd, wr)
``last_*_age``, ``_wit``       global -> compare     global ages (act, col, rd, wr, ref, mrw)
``xpr_age``, ``rrd_age``,      global -> compare     XPR age; RRD age of ``cmd_bank``; age of
``faw_age`` and ``_wit``                             the fourth most recent ACTIVATE
``last_act_bank``,             global -> compare     banks of the last ACTIVATE, READ, WRITE
``last_rd_bank``,
``last_wr_bank``
``judge_en``, ``fig_flat``     config -> compare     registered: judged mask, figures
``ts_now``                     status -> compare     registered time stamp
``s2_cmd``, ``s2_kind``,       compare -> fifo,      registered S2: a command, its kind, the
``s2_bank``, ``s2_ts``,        status                record's bank and stamp, the masks, every
``s2_observed``,                                     rule's spacing, the lowest broken rule's
``s2_broken``,                                       spacing
``s2_spacing_flat``,
``s2_low_spacing``
``overflow_evt``               fifo -> status        the S2 record is dropped
=============================  ====================  ==========================================

What the block cannot see
=========================

Following "DDR Monitors", section 9: nothing electrical and nothing in the
array. It judges spacing in whole cycles of ``clk`` from the pins alone, so a
figure that depends on the device's internal state or temperature is only as
right as the integrator's figure. It does not judge legality (a READ to a
closed bank is the monitor's business) and does not track whether a bank is
open: a PRECHARGE to a bank already closed is judged like any other. History
before the attach is never judged. No refresh obligation is kept here
(``ddr_refresh_auditor``).

Verification plan
=================

Directed cases (top level, default and small set, fixed seeds):

* each rule broken by exactly one cycle (spacing F-1) and met at exactly its
  figure (spacing F);
* each rule disabled, and each rule with a figure of 0 (``cfg_err``), with a
  pair closer than its figure: no violation;
* FAW with the fifth ACTIVATE one cycle early and on time;
* PRECHARGE_ALL against RP and RAS on every open bank, and against WR and RTP;
* late attach: no violation judged from unseen history; the first witnessed
  pair of each rule is judged;
* device reset, then a command at XPR-1, at XPR and in the release cycle;
* a violation burst that overflows the FIFO under back-pressure, with a
  transfer and a push at the same edge while full;
* ``clear_sticky`` in the S2 cycle of a violation, and in the cycle after;
* ``cfg_apply`` in operation, with a command on the pins in the cycle of the
  pulse;
* random legal traffic with zero violations; random traffic with injected
  violations;
* commands judged per clock (a command every cycle) and the latency from a
  command on the pins to ``m_viol_valid``, both printed.

Cover points a bench must hit: every class's pulse; a record with two or more
rules; every rule observed at spacing F-1 and at F with the rule judged; an
unwitnessed pair of every rule (not judged); a saturated age judged against a
figure of ``AGE_MAX``; the FIFO full; OVERFLOW; a transfer and a push at the
same edge; ``m_viol_valid`` held with ``m_viol_ready`` low; a clear in the
cycle of an event; a counter at saturation (unit bench with a small
``CNT_W``); ``cfg_err``; every command kind in S2.
