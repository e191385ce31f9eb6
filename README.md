# ddr_cmd_monitor

A passive DDR command-bus monitor in synthesizable Verilog-2005 for a
broadcast frame-store chip. It sits beside the memory controller, sees only the
controller's command pins and data-phase strobes, and rebuilds bank, row, mode
and transaction state from them alone. It publishes every transaction,
complete or abandoned (with a reason code), each row and burst length flagged
known, unknown or configured, and flags protocol trouble live: per error class
a one-cycle pulse, a sticky flag and a saturating counter, plus a sticky
consistency pin fed by a second, transaction-derived reconstruction of bank
state.

Parameters: `BANKS=16`, `ROW_W=16`, `COL_W=10`, `PEND_DEPTH=8`, `TS_W=16`,
`CNT_W=16`; also built and tested at `BANKS=8, PEND_DEPTH=4`.
Targets: one command per clock at 100 MHz on IHP SG13G2; a transaction report
within 2 cycles of its last data beat.

The specification is `doc/ddr_cmd_monitor.rst`: pins, command truth table, mode
register, legality table, order of effects, framing, queue, report, status.

## Layout

| folder | contents |
|---|---|
| `rtl/` | the units, the constants header `dcm_defs.vh`, the top `ddr_cmd_monitor.v`, file list `ddr_cmd_monitor.f` |
| `sva/` | one bound SystemVerilog checker per unit (each file ends with its `bind`) |
| `sva/formal/` | SymbiYosys jobs and their one-expression property files, `run.sh` |
| `tests/<block>/unit/` | self-checking unit benches, one per unit |
| `tests/<block>/top/` | class-based top-level bench `tb_<block>` (sources in `bench.f`): stimulus, independent reference model, scoreboard, coverage, tests |
| `tests/` | `run_tests.sh` (make test), `coverage.sh`, `mutants.sh` |
| `tests/cases/<block>/` | run lists `unit_tests.txt`, `top_tests.txt` (bench or test, seed, parameter set), `mutants.tsv`, `coverage_exclusions.txt` |
| `flow/<block>/` | OpenROAD flow settings and SDC of a block; `flow/report_summary.sh` reads the reports |
| `doc/` | specification (reStructuredText) |

## Build and test

Tools: Verilator 5.052, slang, Verible, Yosys with `read_slang`; for `make pnr`
the OpenROAD flow scripts in `$FLOW_HOME` with IHP SG13G2 in `$PDK_ROOT`.

    make lint    # Verilator -Wall and slang on RTL and benches, Verible format check
    make test    # every unit and top-level run of tests/cases/; prints "N passed, N failed"
    make elab    # Yosys read_slang at both parameter sets: no latch, loop, undriven or multiply driven net
    make formal  # SymbiYosys proofs of the key control properties (sva/formal/)
    make coverage  # make test again with line and branch coverage: 90 % targets, every cover point hit
    make mutants   # the 30 planted faults of tests/cases/mutants.tsv, each against its test
    make pnr     # release only: OpenROAD flow on IHP SG13G2 into build/pnr

The test command is `make test`. CI runs `bash .ci/run`, which checks the
tools and runs `make lint`, `make test`, `make elab`, `make formal`,
`make coverage` and `make mutants` from a clean `build/`; on a clean clone
with an empty `HOME` it passed in 12 to 17 minutes on 8 cores.

Every simulation is built with `--x-assign unique --x-initial unique` and run
with `+verilator+rand+reset+2` and a fixed seed, with all checkers bound and
assertions on. A run passes only when it exits 0 and prints `TEST PASSED`.

## What works today

- Every unit of the specification in RTL (`rtl/`), wired at the top with no
  logic of its own and nothing tied off; each unit has a bound checker.
- `make lint`: Verilator `-Wall` (RTL at both parameter sets, RTL with
  checkers, every bench) and slang `-Wextra -Werror`, and Verible's format
  check on every RTL, checker and bench file. Waivers are `lint_off`
  comments, each with its reason beside it.
- `make test`: 24 unit-bench runs (each unit, two seeds, every parameterised
  unit also at a smaller set) and 30 top-level runs (12 tests, 2 or 3 seeds each, 12 runs at
  the small set). Unit benches carry their own models written from the
  specification; the top-level bench checks every output of the design on
  every cycle against an independent reference model, and each test adds its
  own checks on the pins. 54 passed, 0 failed on main.
- `make formal`: SymbiYosys k-induction (smtbmc, depth 4) of the key control
  properties of the pending queue, data framer, report, mode state and bank
  tracker, at the defaults and the small set: 9 tasks, all PASS, about 10 s.
  Each property is one expression (`sva/formal/<unit>_props.sv`) and names the
  concurrent property of the unit's checker that it mirrors and that runs in
  every simulation. Each proof assumes of its inputs what the neighbouring
  unit guarantees; those assumptions are listed in the props files.
- `make coverage`: the `make test` lists again with Verilator line and branch
  coverage; merged, 100 % of the RTL's line points (71 of 71) and branch points
  (140 of 140), and every cover point of the benches and checkers hit (71 of
  71), against targets of 90 %, 90 % and all. No exclusion is needed; the
  exclusions file `tests/cases/ddr_cmd_monitor/coverage_exclusions.txt` takes one per line
  with its reason.
- `make mutants`: 30 deliberate one-line faults (`tests/cases/ddr_cmd_monitor/mutants.tsv`,
  lines drawn once with `shuf`, 15 in control logic and 15 in the data path),
  each planted in a copy of `rtl/` and run against the test named in the table
  after that test has passed on the real RTL: 30 killed, none waived.
- `make elab`: Yosys `read_slang`, `proc`, `flatten`, `check -assert` and a
  latch select at both parameter sets: no latch, loop, undriven or multiply
  driven net.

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
| `consistency_fault` | a fault forced into the bank table from the bench raises `consistency_err` with the forced bank |
| `consistency_quiet` | long legal traffic: `consistency_err` stays low |

## Measured figures

| figure | target | measured | measured by |
|---|---|---|---|
| report latency, last data beat on the pins to `m_txn_valid`, ready high | at most 2 cycles | 2 cycles in every top-level run (largest seen) | `make test` (printed by every top-level test) |
| commands acted on per clock, command on every cycle | 1 | 1.000 (10,000 in 10,000 cycles, 3 runs) | `make test`, `one_cmd_per_clock` |
| RTL line points, branch points, cover points (covergroup bins and cover properties) | 90 %, 90 %, all | 71 of 71, 140 of 140, 71 of 71 | `make coverage` |
| planted faults killed | 30 of 30, at most 2 waived | 30 of 30, none waived | `make mutants` |
| cells after synthesis, IHP SG13G2 | under 10,000 (architecture estimate) | 9,522 | `make pnr` flow (synthesis report) |
| worst setup slack at 10 ns (100 MHz), slow corner, after route | no negative slack | +1.70 ns, 0 setup violations | `make pnr` flow (`6_finish.rpt`, read by `flow/report_summary.sh`) |
| worst hold slack, fast corner, after route | no negative slack | +0.12 ns, 0 hold violations | `make pnr` flow (as above) |
| router DRC | none | clean | `make pnr` flow (`5_route_drc.rpt` empty) |

The flow figures come from one run of the stock OpenROAD flow with
`flow/ddr_cmd_monitor/config.mk` and `flow/ddr_cmd_monitor/constraint.sdc`, the settings `make pnr` uses, on a
copy of `rtl/` taken before the last comment-only edits; `make pnr` itself has
not been run on main. The flow reports 95 max-fanout warnings (no slew or
capacitance violation).

## Known issues

A failing run listed here (its name in backquotes, a reason after it) is
reported by `make test` but does not fail it. The other lines are weaknesses,
targets not yet met and features not yet built.

No test run fails on main today.

- Coverage cannot see two files: `rtl/dcm_consistency.v` and the top are
  continuous assignments without conditions, so they have no line or branch
  point (toggle coverage is not collected). The `c_kind` cover in the decoder
  checker sits in a generate loop that Verilator merges into one point, so it
  shows that some command kind was decoded, not each one (the decoder's case
  arms are covered by line points).
- The mutation table's draw fell on six units; none of its 30 lines is in
  `dcm_data_framer`, `dcm_consistency` or `dcm_sync_2ff`. 29 of the 30 are
  first stopped by a bound checker; whether the benches' own checks alone
  would catch them was not measured.
- Two assumptions of the mode-state proof are not proved anywhere: a legal
  mode-register-0 write never carries a reserved field (the decoder's
  `cmd_mode_reserved` check, read but not proved), and the unreset
  configuration filter starts from a normalised word.
- The configuration synchronizer and stability filter are not reset (they
  refill from the pins). If the configuration pins never hold one word for two
  cycles during the first monitor reset, the accepted word can keep its
  power-up value, and the mode can come up CONFIG with illegal fields (write
  latency 0 would wrap the window start). The specification requires the
  reset to be held 8 cycles with the pins steady; the design does not check it.
- Verilator simulates two states, so the checkers' "no X after reset"
  properties and the scoreboard's `!==` comparisons cannot see an X there; they
  mean something only in a four-state simulator. Not done yet (both belong to
  a release): a top-level test on the synthesized netlist, and its run from X
  in Icarus showing every control output known after reset.
- Verilator 5.052 mis-samples a net declared inside a generate loop when it
  is used in `$past` or before `|=>`; the checkers avoid that pattern (they
  use module-level vectors indexed by the loop variable). A new checker that
  uses it may fire falsely or miss a fault.
- An early probe planted two one-line faults in copies of the RTL that an
  earlier form of the top-level bench did not catch: one in the
  lowest-divergent-bank encoder of `dcm_consistency` (the consistency fault
  test forces one bank only) and one in the burst-code guard of
  `dcm_pend_queue` (possibly unreachable: the mode fields are legal whenever
  the mode is not UNKNOWN). Neither is in the mutation table. The encoder
  fault (each divergent bank taken as the lowest) was run by hand on a copy
  against `tb_dcm_consistency` seed 1, which fails on it; the guard fault has
  not been run against the current benches or analysed.
