# Build of every block: lint, test and elab (per landing, all blocks), formal,
# coverage and mutants (blocks past their first closure), synth and pnr (one
# block at a time, BLOCK=<name>), and the monitor's release runs on its flow
# results, netlist-test and xstart. Everything builds into $(BUILD)/.

SHELL     := bash
BUILD     ?= build
JOBS      ?= $(shell nproc)
VERILATOR ?= verilator

# Each block: its unit prefix and the parameter overrides of its small set.
ALL_BLOCKS := ddr_cmd_monitor ddr_cmd_spacing ddr_refresh_auditor ddr_frame_addr_seq
prefix.ddr_cmd_monitor     := dcm
small.ddr_cmd_monitor      := -GBANKS=8 -GPEND_DEPTH=4
prefix.ddr_cmd_spacing     := dcs
small.ddr_cmd_spacing      := -GBANKS=8 -GVIOL_DEPTH=2
prefix.ddr_refresh_auditor := dra
small.ddr_refresh_auditor  := -GBANKS=4 -GINTERVAL_W=14 -GTS_W=8 -GCNT_W=4
prefix.ddr_frame_addr_seq  := dfs
small.ddr_frame_addr_seq  := -GSTREAMS=2 -GBANKS=8
BLOCKS ?= $(ALL_BLOCKS)
# Blocks past their first closure: coverage, formal and mutants run on these.
CLOSED_BLOCKS := ddr_cmd_monitor
BLOCK ?= ddr_cmd_monitor

rtl_of   = $(shell grep '\.v$$' rtl/$(1).f)
sva_of   = $(wildcard $(patsubst rtl/%.v,sva/%_checker.sv,$(call rtl_of,$(1))))
units_of = $(patsubst tests/$(1)/unit/%.sv,%,$(wildcard tests/$(1)/unit/tb_*.sv))
FORMAL_PROPS := $(wildcard sva/formal/*_props.sv)
# A system bench (tests/<block>/system/bench.f) names the file lists of every
# block it joins; its checkers are those of all their units.
sys_lists_of = $(shell sed -n 's|^-f \(rtl/.*\.f\)$$|\1|p' tests/$(1)/system/bench.f 2>/dev/null)
sys_sva_of   = $(sort $(foreach l,$(call sys_lists_of,$(1)), \
                 $(wildcard $(patsubst rtl/%.v,sva/%_checker.sv,$(shell grep '\.v$$' $(l))))))

.PHONY: all lint lint-format lint-formal test elab coverage formal mutants synth pnr clean
all: lint test elab

# ---------------------------------------------------------------- lint
# Warnings are errors: -Wall without -Wno-fatal, slang -Werror. Per block: the
# RTL at both parameter sets, with its checkers, every unit bench, the top bench,
# the X-start bench and any system bench.
lint: $(addprefix lint-,$(BLOCKS)) lint-formal lint-format

lint-%:
	@test -n "$(prefix.$*)" || { echo "unknown block $*"; exit 1; }
	@test -n "$(call units_of,$*)" || { echo "no unit bench in tests/$*/unit"; exit 1; }
	$(VERILATOR) --lint-only -Wall -Irtl -f rtl/$*.f --top-module $*
	$(VERILATOR) --lint-only -Wall -Irtl -f rtl/$*.f --top-module $* $(small.$*)
	$(VERILATOR) --lint-only -Wall --timing -Irtl -f rtl/$*.f $(call sva_of,$*) --top-module $*
	@for tb in $(call units_of,$*); do \
	  echo "lint $$tb"; \
	  $(VERILATOR) --lint-only -Wall --timing -Irtl $(call rtl_of,$*) $(call sva_of,$*) \
	    tests/$*/unit/$$tb.sv --top-module $$tb || exit 1; \
	done
	$(VERILATOR) --lint-only -Wall --timing -Irtl -Itests/$*/top -f rtl/$*.f $(call sva_of,$*) \
	  -f tests/$*/top/bench.f --top-module tb_$*
	slang -Irtl -f rtl/$*.f --top $* -Wextra --error-limit=50 -Werror
	slang -Irtl -f rtl/$*.f --top $* $(small.$*) -Wextra -Werror
	@for tb in $(call units_of,$*); do \
	  echo "slang $$tb"; \
	  slang -Irtl $(call rtl_of,$*) $(call sva_of,$*) tests/$*/unit/$$tb.sv --top $$tb -Werror || exit 1; \
	done
	slang -Irtl -Itests/$*/top -f rtl/$*.f $(call sva_of,$*) -f tests/$*/top/bench.f --top tb_$* -Werror
	$(VERILATOR) --lint-only -Wall --timing --timescale 1ns/1ps -Irtl -f rtl/$*.f \
	  tests/$*/xstart/tb_$(prefix.$*)_xstart.v --top-module tb_$(prefix.$*)_xstart
	slang --timescale 1ns/1ps -Irtl -f rtl/$*.f tests/$*/xstart/tb_$(prefix.$*)_xstart.v \
	  --top tb_$(prefix.$*)_xstart -Werror
	@if [ -f tests/$*/system/bench.f ]; then set -x; \
	  $(VERILATOR) --lint-only -Wall --timing -Irtl -Itests/$*/top $(call sys_sva_of,$*) \
	    -f tests/$*/system/bench.f --top-module tb_$(prefix.$*)_system && \
	  slang -Irtl -Itests/$*/top $(call sys_sva_of,$*) -f tests/$*/system/bench.f \
	    --top tb_$(prefix.$*)_system -Werror; fi

# The monitor's one-expression proof properties, each with its unit.
lint-formal:
	@for props in $(FORMAL_PROPS); do \
	  unit=$$(basename $$props _props.sv); echo "lint $$props"; \
	  $(VERILATOR) --lint-only -Wall --timing -Irtl rtl/$$unit.v rtl/dcm_sync_2ff.v $$props \
	    --top-module $$unit || exit 1; \
	  slang -Irtl rtl/$$unit.v rtl/dcm_sync_2ff.v $$props --top $$unit -Werror || exit 1; \
	done

# --verify takes one file at a time; any file that would change fails lint.
FORMAT_FILES = $(sort $(foreach b,$(BLOCKS),$(call rtl_of,$(b)) $(wildcard rtl/$(prefix.$(b))_defs.vh) \
                 $(call sva_of,$(b)) $(wildcard tests/$(b)/unit/*.sv tests/$(b)/top/*.sv tests/$(b)/top/*.svh \
                 tests/$(b)/system/*.sv tests/$(b)/xstart/*.v)) \
                 $(FORMAL_PROPS))
lint-format:
	@bad=0; for f in $(FORMAT_FILES); do \
	  verible-verilog-format --verify $$f >/dev/null 2>&1 || { echo "not formatted: $$f"; bad=1; }; \
	done; exit $$bad

# ---------------------------------------------------------------- test
# Builds every unit bench and top-level bench of each block (both parameter
# sets), runs the lists in tests/cases/<block>/ and prints "N passed, N failed".
test:
	BLOCKS="$(foreach b,$(BLOCKS),$(b):$(prefix.$(b)))" BUILD=$(BUILD) JOBS=$(JOBS) VERILATOR=$(VERILATOR) bash tests/run_tests.sh

# ---------------------------------------------------------------- elab
# Yosys through read_slang at both parameter sets: no latch, no combinational
# loop, no undriven or multiply driven net (check -assert fails on any).
elab_check = hierarchy -check -top $(1); proc; flatten; opt_clean; check -assert; \
             select -assert-none t:$$dlatch t:$$adlatch t:$$dlatchsr; stat
elab: $(addprefix elab-,$(BLOCKS))
elab-%:
	mkdir -p $(BUILD)
	yosys -q -l $(BUILD)/elab-$*-default.log -p 'read_slang -Irtl -f rtl/$*.f; $(call elab_check,$*)'
	yosys -q -l $(BUILD)/elab-$*-small.log \
	  -p 'read_slang -Irtl -f rtl/$*.f $(subst -G,-G ,$(small.$*)); $(call elab_check,$*)'
	@grep -h -E 'cells$$' $(BUILD)/elab-$*-default.log | tail -n 1 | sed 's/^/$*: /'

# ---------------------------------------------------------------- coverage, formal, mutants
coverage:
	BLOCKS="$(foreach b,$(CLOSED_BLOCKS),$(b):$(prefix.$(b)))" BUILD=$(BUILD) JOBS=$(JOBS) bash tests/coverage.sh

formal:
	BUILD=$(BUILD) bash sva/formal/run.sh

mutants:
	BUILD=$(BUILD) JOBS=$(JOBS) bash tests/mutants.sh

# ---------------------------------------------------------------- pnr
# Release only (not per landing): the stock OpenROAD flow on IHP SG13G2 for
# one block, BLOCK=<name>, into $(BUILD)/pnr-<block>; then the report reader and
# flow/path_slack.tcl: nets without a wire, the port paths' worst setup and hold
# slacks, and the max-fanout violators with the slack of the paths through them.
# The stock flow with the block's settings, in work folder $(1).
flow_make = $(MAKE) -C $(1) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/flow/$(BLOCK)/config.mk \
  DESIGN_HOME=$(CURDIR) NUM_CORES=$(JOBS) WORK_HOME=$(abspath $(1))
pnr:
	mkdir -p $(BUILD)/pnr-$(BLOCK)
	$(call flow_make,$(BUILD)/pnr-$(BLOCK))
	bash flow/report_summary.sh $(BUILD)/pnr-$(BLOCK)
	$(call flow_make,$(BUILD)/pnr-$(BLOCK)) run RUN_SCRIPT=$(CURDIR)/flow/path_slack.tcl \
	  RUN_LOG_NAME_STEM=path_slack | grep -E '^(routing|ports|fanout):'; test "$${PIPESTATUS[0]}" -eq 0

clean:
	rm -rf $(BUILD)

# ---------------------------------------------------------------- synth, netlist-test, xstart
# synth: the stock flow for one block, BLOCK=<name>, as far as its first timing
# report after synthesis (floorplan), in $(BUILD)/synth-<block>; prints the cell
# count and the worst setup slack at the slow corner. Fails if the flow fails or a
# figure cannot be read.
synth:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	mkdir -p $(BUILD)/synth-$(BLOCK)
	$(call flow_make,$(BUILD)/synth-$(BLOCK)) 2_1_floorplan
	bash flow/report_summary.sh --synth $(BUILD)/synth-$(BLOCK)

# netlist-test: the monitor's synthesized netlist from a make pnr work folder
# (PNR_WORK), with the PDK's cells read from Liberty and flattened by Yosys, runs
# one default-set top-level test of the run list in Verilator through the pin
# wrapper in tests/ddr_cmd_monitor/netlist/. The checkers are not built: they bind
# to units that the flat netlist lacks. Fails on a missing netlist, cell model or
# synthesis report, a cell count that differs from the report, a test not in the
# run list, or a run without TEST PASSED.
PNR_WORK     ?= $(BUILD)/pnr-ddr_cmd_monitor
PNR_RESULTS   = $(PNR_WORK)/results/ihp-sg13g2/ddr_cmd_monitor/base
STDCELL       = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell
NETLIST_TEST ?= random_mixed
NETLIST_SEED ?= 1
NL_BUILD      = $(BUILD)/netlist-test
# Liberty cells as modules (hierarchy -check fails on a cell with no model), the
# top's cell count for the report check, then flat, checked and renamed.
nl_gates_script = read_liberty -ignore_miss_func $(STDCELL)/lib/sg13g2_stdcell_typ_1p20V_25C.lib; \
  read_verilog $(PNR_RESULTS)/1_2_yosys.v; hierarchy -check -top ddr_cmd_monitor; \
  tee -q -o $(NL_BUILD)/cells.txt stat ddr_cmd_monitor; flatten; hierarchy -top ddr_cmd_monitor; \
  check -assert; rename ddr_cmd_monitor ddr_cmd_monitor_gates; write_verilog -noattr $(NL_BUILD)/gates.v
.PHONY: netlist-test xstart
netlist-test:
	@test -s $(PNR_RESULTS)/1_2_yosys.v || { echo "TEST FAILED: no netlist $(PNR_RESULTS)/1_2_yosys.v"; exit 1; }
	@grep -qx '$(NETLIST_TEST) $(NETLIST_SEED) default' tests/cases/ddr_cmd_monitor/top_tests.txt || \
	  { echo "TEST FAILED: '$(NETLIST_TEST) $(NETLIST_SEED) default' is not in the run list"; exit 1; }
	rm -rf $(NL_BUILD) && mkdir -p $(NL_BUILD)
	TMPDIR=/tmp yosys -q -l $(NL_BUILD)/gates.log -p '$(nl_gates_script)'
	@report=$$(find $(PNR_WORK)/reports -name synth_stat.txt | head -n 1); \
	  flow=$$(awk '/cells$$/ { print $$1; exit }' "$$report" 2>/dev/null); \
	  read=$$(awk '/ submodules$$/ { print $$1; exit }' $(NL_BUILD)/cells.txt); \
	  echo "netlist cells: $$read; synthesis report: $${flow:-missing}"; \
	  [ -n "$$flow" ] && [ "$$flow" = "$$read" ] || { echo "TEST FAILED: cell count differs from the report"; exit 1; }
	source tests/sim_flags.sh && $(VERILATOR) $$VL_BASE_FLAGS -Wno-DECLFILENAME -Werror-PINMISSING \
	  -Mdir $(NL_BUILD)/obj --top-module tb_ddr_cmd_monitor -Itests/ddr_cmd_monitor/top \
	  $(NL_BUILD)/gates.v -f tests/ddr_cmd_monitor/top/bench.f tests/ddr_cmd_monitor/netlist/ddr_cmd_monitor.sv \
	  > $(NL_BUILD)/build.log 2>&1 || { tail -n 20 $(NL_BUILD)/build.log; echo "TEST FAILED: build"; exit 1; }
	cd $(NL_BUILD)/obj && timeout 600 ./Vtb_ddr_cmd_monitor +verilator+rand+reset+2 \
	  +verilator+seed+$(NETLIST_SEED) +seed=$(NETLIST_SEED) +test=$(NETLIST_TEST) > ../run.log 2>&1; \
	  echo "exit=$$?" >> ../run.log
	@tail -n 4 $(NL_BUILD)/run.log
	@grep -qx 'exit=0' $(NL_BUILD)/run.log && grep -q '^TEST PASSED' $(NL_BUILD)/run.log && \
	  ! grep -q 'TEST FAILED' $(NL_BUILD)/run.log

# xstart: the routed netlist of a make pnr work folder (PNR_WORK) in Icarus with
# the PDK's cell models and no timing, every flop starting X; the bench in
# tests/ddr_cmd_monitor/netlist/ resets the monitor with defined pins, runs
# command traffic and checks each cycle that every control output is 0 or 1.
# Fails on a missing netlist or cell model, an X or Z output bit, a check count
# short of the bench's cycles, or a run without TEST PASSED.
XS_BUILD = $(BUILD)/xstart
xstart:
	@test -s $(PNR_RESULTS)/6_final.v || { echo "TEST FAILED: no routed netlist $(PNR_RESULTS)/6_final.v"; exit 1; }
	rm -rf $(XS_BUILD) && mkdir -p $(XS_BUILD)
	iverilog -gno-specify -o $(XS_BUILD)/sim -s tb_dcm_xstart $(STDCELL)/verilog/sg13g2_stdcell.v \
	  $(STDCELL)/verilog/sg13g2_udp.v $(PNR_RESULTS)/6_final.v tests/ddr_cmd_monitor/xstart/tb_dcm_xstart.v \
	  > $(XS_BUILD)/build.log 2>&1 || { tail -n 20 $(XS_BUILD)/build.log; echo "TEST FAILED: build"; exit 1; }
	timeout 600 vvp -n $(XS_BUILD)/sim > $(XS_BUILD)/run.log 2>&1; echo "exit=$$?" >> $(XS_BUILD)/run.log
	@grep -E '^(xstart|TEST)|directed traffic|before the first edge|CHECK FAILED' $(XS_BUILD)/run.log
	@grep -qx 'exit=0' $(XS_BUILD)/run.log && grep -q '^TEST PASSED' $(XS_BUILD)/run.log && \
	  ! grep -q 'TEST FAILED' $(XS_BUILD)/run.log
