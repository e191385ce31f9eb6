# DDR command-bus monitor and its companion blocks

Passive checkers in synthesizable Verilog-2005 for a broadcast frame-store
chip. Each sits beside the memory controller, drives nothing toward it, and
is a block of its own: its own top, file list, specification, bound
checkers, benches and flow settings, usable without the others.

| block | what it does | specification | state |
|---|---|---|---|
| `ddr_cmd_monitor` | rebuilds bank, row, mode and transaction state from the command pins and data-phase strobes; publishes every transaction, complete or abandoned with a reason, each row and burst length flagged known, unknown or configured; live error status and a second, transaction-derived view of bank state | `doc/ddr_cmd_monitor.rst` | release 1.0 |
| `ddr_cmd_spacing` | judges fifteen command-to-command spacing rules (RCD, RP, RAS, RC, RRD, FAW, CCD, RTW, WTR, WR, RTP, RFC, MRD, MOD, XPR) against configured figures; violation stream with a FIFO, per-rule smallest spacing | `doc/ddr_cmd_spacing.rst` | features complete; lint, test, elab |
| `ddr_refresh_auditor` | keeps the least and greatest refresh debt consistent with the pins (1x, 2x, 4x fine granularity); OVERDUE, EXCESS, BANK_OPEN and CONFIG only when provable | `doc/ddr_refresh_auditor.rst` | features complete; lint, test, elab |
| `ddr_frame_addr_seq` | taps a stream of the monitor's report fields and checks that each configured frame-buffer stream walks its region in raster order (JUMP, SHORT_FRAME, LOST, BURST, UNPLACED, CONFIG) | `doc/ddr_frame_addr_seq.rst` | features complete; lint, test, elab |

All blocks: one clock `clk` at 100 MHz on IHP SG13G2, synchronous active-low
`rst_n` (releasing it mid-traffic is the late attach), registered inputs and
outputs, one command or transfer judged per clock. The two command-pin
companions reuse the monitor's decoder `rtl/dcm_cmd_decode.v` (its truth table
is the project's own, in the monitor's specification). Coverage, formal,
mutants and `make pnr` run on the monitor; the companions take them at their
first closure.

## Layout

| folder | contents |
|---|---|
| `rtl/` | per block: top `<block>.v` (wiring only), file list `<block>.f`, units `<prefix>_*.v`, constants `<prefix>_defs.vh`; prefixes `dcm`, `dcs`, `dra`, `dfs` |
| `sva/` | one bound SystemVerilog checker per unit, `<unit>_checker.sv` (each ends with its `bind`); a block's checkers are those of the units in its file list |
| `sva/formal/` | the monitor's SymbiYosys jobs and one-expression property files, `run.sh` |
| `tests/<block>/unit/` | self-checking unit benches, one per unit |
| `tests/<block>/top/` | class-based top-level bench `tb_<block>` (sources in `bench.f`): stimulus, independent reference model, scoreboard, coverage, tests |
| `tests/ddr_frame_addr_seq/system/` | system bench: `ddr_cmd_monitor` driven from its pins, its report port on the sequence checker's tap |
| `tests/<block>/xstart/` | four-state X-start bench `tb_<prefix>_xstart.v` (plain Verilog, Icarus): from unknown registers, every output checked for X or Z each cycle after a one-edge reset, on the RTL in `make test`; the monitor's also on its routed netlist |
| `tests/ddr_cmd_monitor/netlist/` | pin wrapper for the netlist test |
| `tests/cases/<block>/` | run lists `unit_tests.txt`, `top_tests.txt`, `system_tests.txt`; the monitor's `mutants.tsv` and `coverage_exclusions.txt` |
| `tests/` | `run_tests.sh` (make test), `sim_flags.sh`, `coverage.sh`, `mutants.sh` |
| `flow/<block>/` | OpenROAD flow settings `config.mk` and `constraint.sdc` of a block; `flow/report_summary.sh` reads the flow's reports |
| `doc/` | one specification per block (reStructuredText) |

## Build and test

Tools: Verilator 5.052, slang, Verible, Yosys with `read_slang`, SymbiYosys
(yices, bitwuzla), Icarus Verilog; for `make synth`, `make pnr`,
`make netlist-test` and `make xstart` the OpenROAD flow scripts in
`$FLOW_HOME` with IHP SG13G2 in `$PDK_ROOT`.

    make lint      # per block: Verilator -Wall and slang -Werror on RTL (both sets), checkers, every bench; Verible format check
    make test      # every run of tests/cases/<block>/, then each block's X-start bench on its RTL in Icarus; prints "N passed, N failed"
    make elab      # Yosys read_slang at both sets: no latch, loop, undriven or multiply driven net
    make formal    # the monitor's SymbiYosys proofs (sva/formal/)
    make coverage  # the monitor's runs again with line and branch coverage: 90 % targets, every cover point hit
    make mutants   # the monitor's 30 planted faults of tests/cases/ddr_cmd_monitor/mutants.tsv
    make synth BLOCK=<block>   # stock flow to the floorplan: cells and worst setup slack at 10 ns
    make pnr BLOCK=<block>     # release: stock OpenROAD flow to a routed layout in build/pnr-<block>, its figures and max-fanout violators
    make netlist-test          # the monitor's synthesized netlist runs one top-level test
    make xstart                # the monitor's routed netlist from X in Icarus: control outputs known after reset

`BLOCKS="<block> ..."` limits lint, test and elab to some blocks; all four by
default. The test command is `make test`. CI runs `bash .ci/run`, which checks
the tools and runs `make lint`, `make test`, `make elab`, `make formal`,
`make coverage` and `make mutants` from a clean `build/`; on a clean clone
with an empty `HOME` it passed in 27 minutes on 8 cores on an otherwise
idle machine (258 runs of `make test`, all passed). Each build keeps only its
executable; `build/` peaked at about 1 GB in an earlier full run (not
measured in the latest).

Every simulation is built with `--x-assign unique --x-initial unique` and run
with `+verilator+rand+reset+2` and a fixed seed, with all checkers bound and
assertions on. A run passes only when it exits 0 and prints `TEST PASSED`.
Every bench has a cycle watchdog, and every top-level scoreboard checks every
output of its design on every cycle against a reference model written from
the specification, counting its checks per output group and failing on a
group never checked.

## ddr_cmd_monitor, release 1.0

Parameters: `BANKS=16`, `ROW_W=16`, `COL_W=10`, `PEND_DEPTH=8`, `TS_W=16`,
`CNT_W=16`; also built and tested at `BANKS=8, PEND_DEPTH=4`. Targets: one
command per clock at 100 MHz on IHP SG13G2; a transaction report within 2
cycles of its last data beat. The specification (`doc/ddr_cmd_monitor.rst`)
holds the pins, the command truth table, mode register 0, the legality table,
the order of effects, framing, queue, report and status. After a monitor
reset the mode is UNKNOWN until the configuration filter, reset to the
invalid word, accepts a pin word; with steady pins the mode is CONFIG from
the fifth cycle after the release, and a reset may be one cycle long.

What was run for the release, on main unless said otherwise:

- `make lint`, `make test`, `make elab`, `make formal`, `make coverage` and
  `make mutants`, all through `.ci/run` on a clean clone.
- `make test`: 24 unit runs and 42 top-level runs of the monitor (17 tests,
  both parameter sets). Every top-level run checks every output on every cycle
  against the independent reference model (bank state in an associative array
  keyed by bank).
- `make formal`: SymbiYosys k-induction of the key control properties of the
  pending queue, data framer, report, mode state and bank tracker, and of the
  decoder and bank tracker together, at the defaults and the small set: 11
  tasks in 6 jobs, all PASS. Each property is one expression
  (`sva/formal/<unit>_props.sv`) and is mirrored by a concurrent property in
  the unit's checker that runs in every simulation. Proved among them: a legal
  mode-register-0 write never carries a reserved field (over decoder and bank
  tracker, no assumption); the mode state comes out of reset at the invalid
  word and never shows a reserved burst code unless the mode is UNKNOWN (which
  is why the pending queue has no guard for one); the report takes the slot
  finishing now (last beat or missed beat) only when no slot is kept by a
  stall, takes a LIVE slot only then, and is never left empty when a slot
  could load; a slot it takes otherwise is of the kept slots if there are any
  and no slot of that pool is older (with the age matrix left free, the proof
  does not show that one is taken; simulation checks that).
- `make pnr` (stock OpenROAD flow, `flow/ddr_cmd_monitor/`), on a clone of
  main at the commit "Report: step-2 finishes in the order they finished";
  the monitor's RTL, flow settings and the report reader have not changed
  since. It took 91 minutes on 8 cores beside other builds and tests. The
  routed netlist of that run was then used by `make netlist-test` and `make
  xstart` from main (`PNR_WORK` pointing at it).
- Port constraints (`flow/<block>/constraint.sdc`, every block alike): each
  input arrives 0 to 2.0 ns after the edge (20 % of the period at most, no
  minimum clock-to-output assumed of its driver) and each output must be
  valid 2.0 ns before the edge and held 0 ns after it; every input is driven
  by an `sg13g2_buf_4` and every output loads one `sg13g2_buf_4` input, so the
  hold checks and slews at the ports are real ones. No timing exception.

| figure | target | measured | measured by |
|---|---|---|---|
| report latency, last data beat on the pins to `m_txn_valid`, `m_txn_ready` high since the last kept slot was loaded | at most 2 cycles | 2 cycles in every top-level run (largest seen) | `make test` (printed by every top-level test) |
| commands acted on per clock, command on every cycle | 1 | 1.000 (10,000 in 10,000 cycles, 3 runs) | `make test`, `one_cmd_per_clock` |
| RTL line points, branch points, cover points | 90 %, 90 %, all | 68 of 68, 138 of 138, 73 of 73 | `make coverage` |
| planted faults killed | 30 of 30, at most 2 waived | 30 of 30 killed, none waived | `make mutants` |
| cells after synthesis, IHP SG13G2 | under 10,000 (architecture estimate) | 9,793 | `make pnr` (synthesis report) |
| worst setup slack at 10 ns, slow corner, after route | no negative slack | +1.77 ns, 0 setup violations | `make pnr` (`6_finish.rpt`, read by `flow/report_summary.sh`) |
| worst hold slack, fast corner, after route | no negative slack | +0.08 ns, 0 hold violations | `make pnr` (as above) |
| port paths after route: from inputs, to outputs | no negative slack | setup (slow) +4.48 ns, +6.52 ns; hold (fast) +0.08 ns, +0.45 ns; the clock-tree step inserted 79 hold buffers for 49 endpoints | `make pnr` (`flow/path_slack.tcl`; buffers from the flow's `4_1_cts.log`) |
| routing | every net routed, no router DRC violation | 11,273 signal nets of two or more pins, 0 without a wire; router DRC clean after 7 iterations; 0 antenna, slew and capacitance violations | `make pnr` (`flow/path_slack.tcl`; `5_route_drc.rpt` empty) |
| max-fanout warnings | none on a path under 1 ns of slack | 89, all clock-tree nets (`clknet_0_clk`, which drives clock buffers only, and 88 `clknet_leaf_*`), on no data path; the flops they clock have at least +1.77 ns | `make pnr` (`flow/path_slack.tcl`) |
| synthesized netlist, one top-level test | passes | `random_mixed` seed 1 passes on the flow's netlist with the PDK's Liberty cells: 1,097,414 checks, 0 errors | `make netlist-test` |
| routed netlist from X in Icarus | every control output known after reset | one-edge reset, then 681 cycles with traffic: 108,279 control-output bits checked, 0 X or Z | `make xstart` |

### The top-level tests

| test | what it shows |
|---|---|
| `main_path` | ACTIVATE, READ/WRITE, data, report at every burst length and a spread of latencies; read and write latencies that differ, windows finishing out of issue order |
| `one_cmd_per_clock` | 10,000 cycles with a command on every cycle across all banks |
| `queue_overflow` | queue filled with long-latency short bursts, one more column command dropped, counted, pulsed, sticky; back-pressure filling the queue |
| `late_attach` | monitor reset released mid-stream with and without valid configuration pins; UNKNOWN rows, no false illegal commands, PRECHARGE-ALL resynchronises |
| `precharge_all_mid_burst` | every live transaction abandoned PRECHARGE_ALL, the one in its data phase too; its later strobes orphan |
| `orphan_data` | strobes with an empty queue, after an abandonment, of the wrong direction |
| `cfg_change_queue_full` | a pin change waiting behind a full queue, applied on the first cycle with nothing live; a mode write discarding a waiting request |
| `mode_sources` | mode from a mode write (KNOWN), from the pins (CONFIG), from neither (UNFRAMED) |
| `illegal_rows` | every illegal row of the legality table, precharge with two accesses outstanding, access to a closed bank, device reset mid-burst |
| `random_mixed` | mixed legal and illegal traffic with device and monitor resets in operation |
| `reset_cfg_change` | one-cycle monitor resets with the configuration pins changing during and right after them, from random initial state, and a one-edge power-up reset |
| `consistency_fault` | a fault forced into the bank table from the bench raises `consistency_err` with the forced bank |
| `consistency_fault_two_banks` | two banks forced at once: `consistency_bank` is the lower one |
| `consistency_fault_open_row` | a row mismatch forced on an OPEN bank |
| `consistency_quiet` | long legal traffic: `consistency_err` stays low |
| `stall_order` | eight WRITEs with the consumer stalled for three cycles: the completion kept during the stall goes before the one finishing when it ends, each report in the cycle the specification gives; then a walk of reads and writes in bursts of 4, 8 and 16 beats under short random stalls: each direction's reports in command order, no OVERFLOW, 2 cycles after the last beat once the stalls have drained |
| `missed_beat_stream` | a read on every cycle at latencies needing every slot and all but one, one strobe missing: its DATA_INCOMPLETE report 2 cycles after the missing strobe, every other report 2 cycles after its beat, no OVERFLOW or ORPHAN_DATA |

## ddr_cmd_spacing

Taps the monitor's command pins (`s_ddr_reset_n`, `cs_n`, `ras_n`, `cas_n`,
`we_n`, `ba`, `addr`) and judges fifteen rules, each with an enable bit, a
figure (`FIG_W=8` bits) and an error class. Per-bank and global saturating
ages with witnessed bits: after a late attach no rule is judged from unseen
history, and the first witnessed pair is. PRECHARGE-ALL counts as a precharge
of every bank; FAW uses the last four ACTIVATEs. Every rule is a parallel
compare; one pipeline stage after the compare feeds status and the violation
FIFO (`VIOL_DEPTH=4`), so a command on the pins shows on `m_viol_valid` 3
cycles later with an empty FIFO. Overflow of the FIFO is counted, pulsed and
sticky. Per rule the smallest spacing since the last clear. Parameters
`BANKS=16, ROW_W=16, TS_W=16, CNT_W=16, FIG_W=8, VIOL_DEPTH=4`; small set
`BANKS=8, VIOL_DEPTH=2`.

Tests: 21 unit runs (seven units, two seeds and a smaller set each) and 41
top-level runs: `rule_edges` (every rule broken by one cycle and met at its
figure), `rule_disabled`, `faw_window`, `prea_all_banks`, `late_attach`,
`dev_reset_xpr`, `fifo_overflow` (under back-pressure), `clear_same_cycle`,
`cfg_apply_live`, `age_saturation`, `rate_latency`, `random_legal` (zero
violations), `random_inject`, `random_attach`, `cfg_zero_disabled` (a zero
figure is a CONFIG error only on an enabled rule), `reset_wins_apply`,
`count_saturation` (every counter to its maximum at 16 bits, the stamp past
its wrap), `first_err_lowest` (one command breaking several rules), at both
sets. The reference
model keeps each bank's history as cycle numbers in an associative array and
judges by subtraction, a different route from the design's ages.

## ddr_refresh_auditor

Taps the same command pins and keeps the controller's refresh debt as a least
and a greatest value consistent with the pins (`debt_lo`, `debt_hi`,
`debt_exact`), counted on its own interval timer; the unknown phase of the
controller's timer is covered by the specification's pairing rule. OVERDUE
only when even the least debt is above the postponement limit (once per
interval while it stays there), EXCESS only when even the greatest debt is
below the pull-in limit after a REFRESH, BANK_OPEN only for a bank provably
OPEN in its own open-bank view, CONFIG for a setting that cannot be judged
(zero interval, a limit above 8, reserved mode, or an interval that is not a
multiple of the 2x or 4x factor). Bounds narrow instead of implying an
unprovable violation. After a report the crossed bound is set to the limit
and the other becomes unknown (`debt_lo` at the most negative, `debt_hi` at
the most positive value) until the next apply, device reset or block reset,
so a controller's recovery from a reported violation is never reported as
the other class. After a
device reset the debt waits at (0, 0) (`debt_waiting`) until the first
REFRESH or ACTIVATE starts the service. Pins to error pulse: 2 cycles.
Parameters `BANKS=16, ROW_W=16, INTERVAL_W=16, DEBT_W=7, TS_W=16, CNT_W=16`;
small set `BANKS=4, INTERVAL_W=14, TS_W=8, CNT_W=4`.

Tests: 20 unit runs (six units) and 48 top-level runs: `postpone_limit`,
`pullin_limit` (each exactly at the limit and one beyond), `fgr_modes`,
`refresh_bank_open`, `refresh_banks_unknown`, `late_attach_narrowing` (the
specification's worked example cycle by cycle), `device_reset_exact`,
`mode_change`, `invalid_settings`, `clear_in_violation`, `legal_random` (zero
errors), `injected_random`, `reset_in_operation`, `rate_latency`,
`saturation`, `rescale_corners` (an apply's clamps on both sides, the
worst-debt floor), `service_before_apply`, `recovery_other_class` (an
OVERDUE paid back and an EXCESS run out, neither reported as the other
class; an apply re-arms it). The reference model keeps the set of every debt value
consistent with the pins and takes its least and greatest member each cycle;
a controller model keeps its own debt and timer phase, and a watcher checks
that the controller's true debt lies inside the published bounds.

## ddr_frame_addr_seq

Taps a valid/ready transaction stream with the monitor's report fields
(`s_txn_*`, both handshake wires inputs) and checks per stream (`STREAMS=4`)
that each walks its region in raster order under either address map
(row-bank-column or bank-row-column): the first transfer anchors, each later
one must sit at the expected next address, the region's end wraps and counts.
JUMP, SHORT_FRAME, LOST (an abandoned transfer inside a region, one hole one
error; an abandon with reason UNFRAMED, data the producer did not frame, is
no evidence of a hole and raises nothing), BURST, UNPLACED (row flagged unknown: counted, not judged) and
CONFIG (an illegal setting or two enabled regions that overlap). Per stream:
position known, frame count, address of its latest error. Three register
stages: a transfer on the tap shows its error pulse 3 cycles later.
Parameters `STREAMS=4, BANKS=16, ROW_W=16, COL_W=10, TS_W=16, CNT_W=16`; small
set `STREAMS=2, BANKS=8`.

Tests: 16 unit runs (five units), 35 top-level runs (`clean_frames` on four
interleaved streams with both maps, `skip_repeat_back`, `early_restart`,
`abandoned_write`, `wrong_burst`, `unknown_rows`, `overlap_regions`,
`late_attach`, `apply_mid_run`, `clear_same_cycle`, `random_faults`,
`rate_latency`, `counter_saturation` at 16 bits, `address_space_edges`,
`unframed_walk`: 64 UNFRAMED abandons raise nothing, one of another reason
is LOST) and 7 system runs of `ddr_cmd_monitor` driven from its command pins
with its report port on the tap: `frames_and_lost` (two frames written and
two read, one write whose data never comes abandoned by the monitor and seen
here as LOST), `stalled_consumer` (a raster walk with the consumer holding
`m_txn_ready` low for short spells: no JUMP, SHORT_FRAME, LOST or OVERFLOW)
and `reset_without_mode_pins` (the monitor reset mid-walk with
`cfg_valid` low, then a walk on a new row reported UNFRAMED: no LOST).

## Companion figures

| figure | target | `ddr_cmd_spacing` | `ddr_refresh_auditor` | `ddr_frame_addr_seq` | measured by |
|---|---|---|---|---|---|
| judged per clock, input every cycle | 1 | 1.000 (100 in 100) | 1.000 | 1.000 (600 in 600) | `make test`, `rate_latency` |
| latency, pins (tap) to error pulse | the specification's | 3 cycles (`m_viol_valid`, empty FIFO) | 2 cycles | 3 cycles | `make test`, `rate_latency` |
| cells after synthesis, IHP SG13G2 | - | 10,374 | 2,958 | 9,323 | `make synth BLOCK=<block>` |
| worst setup slack at 10 ns, slow corner, floorplan | no negative slack | +5.41 ns | +2.71 ns | +4.36 ns | `make synth BLOCK=<block>` |

`make synth` runs the stock flow with the block's `flow/<block>/config.mk`
as far as the floorplan, where the flow first reports timing (no placement or
wire parasitics, ideal clocks); the figures are from runs on main of each
block's present RTL with the port constraints of the monitor's section (minimum delays, driving cell,
load). `make pnr` has not been run on the companion blocks, so their hold
slack, at the ports or elsewhere, has not been measured.

## Known issues

A failing run listed here (its name in backquotes, a reason after it) is
reported by `make test` but does not fail it. The other lines are weaknesses
and limits; none is a known data corruption or hang.

No test run fails on main today.

- Verilator simulates two states, so the checkers' "no X after reset"
  properties and the scoreboards' `!==` comparisons cannot see an X in
  simulation. The four-state checks are the X-start benches in Icarus: on
  every block's RTL in `make test`, and for the monitor also on its routed
  netlist (`make xstart`). An RTL `if` on an unknown takes its else branch, so
  the RTL runs can miss an X that a gate-level run would show; the companion
  blocks have no gate-level run. The X-start benches run the default set
  only, check X and Z only (values are the scoreboards' job), and the
  companions' benches show that each error class fires in their directed part,
  not in their random part.
- `make netlist-test` builds the netlist without the bound checkers (they bind
  to units that the flat netlist lacks) and runs one test at the default set;
  its pin wrapper repeats the top's port list and the names of the registers
  the bench's fault injection forces, so a port change needs a wrapper edit.
- Coverage (monitor) cannot see two files: `rtl/dcm_consistency.v` and the top
  are continuous assignments without conditions, so they have no line or
  branch point (toggle coverage is not collected). The `c_kind` cover in the
  decoder checker sits in a generate loop that Verilator merges into one
  point, so it shows that some command kind was decoded, not each one.
- The mutation table's draw fell on six units; none of its 30 lines is in
  `dcm_data_framer`, `dcm_consistency` or `dcm_sync_2ff`. Most are first
  stopped by a bound checker; whether the benches' own checks alone would catch
  them was not measured.
  After the release's RTL changes 17 rows were re-pointed to the same text on
  its new line; m26's drawn statement (the monitor-reset load of the mode
  resolution) now loads UNKNOWN, so its row keeps that statement with a wrong
  reset resolution as the fault.
- Monitor report order after a stall: kept slots go by column command. Within
  one direction that is the order their windows finish; a later column
  command of the other direction with a shorter latency can finish first, and
  if both were kept by a stall they are published in command order (as the
  specification's "Report" states). No test drives that case.
- The report proof shows that a slot taken without a bypass is the oldest of
  its pool (kept slots first) but, with the age matrix left free, not that
  one is taken whenever a slot could load; that, and the one-hot release the
  pending-queue proof assumes, are checked in simulation only (the report
  checker's `a_oldest_first`, `a_release_is_load`, `a_release_onehot`).
- Stall tests' limits: `stalled_consumer` checks that each report comes in
  command order and never early, not how late it may be; `reset_without_mode_pins`
  keeps the consumer ready throughout. In `stall_order` the cover point for a
  kept slot loaded ahead of a transaction finishing now is counted from the
  bench's stimulus view, not from the outputs. The report unit bench's random
  part also draws command abandons with reason DATA_INCOMPLETE, which the queue
  never produces; the specification counts them as kept, as the design does.
- The report latency printed by every monitor top-level run is measured on
  complete reports only; the 2-cycle report of a missed beat is checked by
  `missed_beat_stream` and, in every run, by the scoreboard's cycle-by-cycle
  comparison with the model.
- Verilator 5.052 mis-samples a net declared inside a generate loop when it
  is used in `$past` or before `|=>`; the checkers avoid that pattern. A new
  checker that uses it may fire falsely or miss a fault.
- Verilator 5.052 drops a clocking-block drive whose value equals the
  clocking variable's random power-up value, so a pin assigned directly at
  time 0 to another value stays there. The monitor's bench also assigns its
  first pin word directly; a new bench that mixes the two can hit this.
- `ddr_frame_addr_seq`: two enabled streams may not overlap whatever their
  directions (the architecture's rule), so one configuration cannot check both
  the writing and the reading of the same frame buffer; `frames_and_lost`
  uses two buffers, and `stalled_consumer` judges the reading of the buffer it
  wrote under a second configuration applied between the two walks. Its first-error stamps are the tapped `issue_ts`/`end_ts` (the
  producer's time base), 0 for CONFIG.
- `ddr_refresh_auditor`: a violation shorter than one interval of timer-phase
  uncertainty is not provable and not reported; every apply restarts the timer
  and widens the bounds by one; a late attach during the device's
  initialisation (the auditor's reset released after the device reset) can
  report OVERDUE for a legal controller that has not yet started its refresh
  service, because nothing on the pins tells initialisation from service; the
  start of service after a device reset is the first REFRESH or ACTIVATE, an
  assumption the specification states with its consequences. After a report
  of one class the other class is not judged until the next apply, device
  reset or block reset (its bound is unknown): a controller that pulls in too
  far and later stops refreshing is not reported OVERDUE until then. A system
  that has handled a report re-arms the other class by applying the setting
  again.
- `ddr_cmd_spacing`: `min_spacing` at `AGE_MAX` cannot tell "no pair seen"
  from "a pair 255 or more cycles apart"; bank state is not tracked, so a
  PRECHARGE to a closed bank is judged like any other; the pipeline stage after
  the compare was added by design, not because synthesis needed it.
- Counter saturation at the default 16-bit width: reached at top level by
  `count_saturation` (spacing) and `counter_saturation` (frame-address);
  for the refresh auditor only `refresh_count` and `excess_count` saturate
  at top level (`saturation`), the others in its unit bench with `CNT_W=4`
  and at its small set; for the monitor only in its unit benches (`CNT_W=4`).
- Companion blocks before their first closure: no coverage, formal or
  mutation run. Their benches print their cover points but a missed point
  fails no run. Twelve faults planted by hand per companion, on copies outside
  the repository (not the requirements' drawn table), were each caught by
  `make test` once the tests named above were added; in most the bench's
  scoreboard fails as well as a bound checker. The spacing checkers rebuild
  some of the design's own expressions, so the independent check there is the
  scoreboard's model; the frame-address configuration checker checks that an
  active stream is legal, not that a legal stream is made active (the
  scoreboard checks both). Some unit benches exit 0 after printing
  `TEST FAILED`; the runner judges a run by its printed verdict as well as its
  exit code, so such a run still fails.
- Unit benches repeat their check bookkeeping (expect functions, the cycle
  engine, the watchdog) bench by bench; each keeps its own encodings on
  purpose, for independence from the design and from each other.
