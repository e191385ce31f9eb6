# ddr_cmd_monitor: lint, test, elab, formal, coverage and mutants (all run by
# .ci/run), and pnr (release only). Everything builds into build/; `all` is the
# quick set lint, test and elab.

SHELL        := bash
BUILD        ?= build
JOBS         ?= $(shell nproc)
VERILATOR    ?= verilator
RTL_F        := rtl/ddr_cmd_monitor.f
RTL_SRCS     := $(shell grep '\.v$$' $(RTL_F))
SVA_SRCS     := $(wildcard sva/*.sv)
FORMAL_PROPS := $(wildcard sva/formal/*_props.sv)
UNIT_BENCHES := $(patsubst tests/unit/%.sv,%,$(wildcard tests/unit/tb_*.sv))
TOP_SRCS     := tests/top/dcm_tb_if.sv tests/top/dcm_tb_pkg.sv tests/top/tb_top.sv
TOP_DEPS     := $(wildcard tests/top/*.sv tests/top/*.svh)
SMALL_SET    := -GBANKS=8 -GPEND_DEPTH=4

.PHONY: all lint lint-verilator lint-slang lint-format test elab coverage formal mutants pnr clean
all: lint test elab

# ---------------------------------------------------------------- lint
lint: lint-verilator lint-slang lint-format

# Warnings are errors here: -Wall without -Wno-fatal.
lint-verilator:
	$(VERILATOR) --lint-only -Wall -Irtl -f $(RTL_F) --top-module ddr_cmd_monitor
	$(VERILATOR) --lint-only -Wall -Irtl -f $(RTL_F) --top-module ddr_cmd_monitor $(SMALL_SET)
	$(VERILATOR) --lint-only -Wall --timing -Irtl -f $(RTL_F) $(SVA_SRCS) --top-module ddr_cmd_monitor
	@for tb in $(UNIT_BENCHES); do \
	  echo "lint $$tb"; \
	  $(VERILATOR) --lint-only -Wall --timing -Irtl $(RTL_SRCS) $(SVA_SRCS) tests/unit/$$tb.sv \
	    --top-module $$tb || exit 1; \
	done
	$(VERILATOR) --lint-only -Wall --timing -Irtl -Itests/top -f $(RTL_F) $(SVA_SRCS) $(TOP_SRCS) --top-module tb_top
	@for props in $(FORMAL_PROPS); do \
	  unit=$$(basename $$props _props.sv); echo "lint $$props"; \
	  $(VERILATOR) --lint-only -Wall --timing -Irtl rtl/$$unit.v rtl/dcm_sync_2ff.v $$props \
	    --top-module $$unit || exit 1; \
	done

lint-slang:
	slang -Irtl -f $(RTL_F) --top ddr_cmd_monitor -Wextra --error-limit=50 -Werror
	slang -Irtl -f $(RTL_F) --top ddr_cmd_monitor $(SMALL_SET) -Wextra -Werror
	@for tb in $(UNIT_BENCHES); do \
	  echo "slang $$tb"; \
	  slang -Irtl $(RTL_SRCS) $(SVA_SRCS) tests/unit/$$tb.sv --top $$tb -Werror || exit 1; \
	done
	slang -Irtl -Itests/top -f $(RTL_F) $(SVA_SRCS) $(TOP_SRCS) --top tb_top -Werror
	@for props in $(FORMAL_PROPS); do \
	  unit=$$(basename $$props _props.sv); echo "slang $$props"; \
	  slang -Irtl rtl/$$unit.v rtl/dcm_sync_2ff.v $$props --top $$unit -Werror || exit 1; \
	done

# --verify takes one file at a time; any file that would change fails lint.
lint-format:
	@bad=0; for f in $(RTL_SRCS) rtl/dcm_defs.vh $(SVA_SRCS) $(FORMAL_PROPS) $(wildcard tests/unit/*.sv) $(TOP_DEPS); do \
	  verible-verilog-format --verify $$f >/dev/null 2>&1 || { echo "not formatted: $$f"; bad=1; }; \
	done; exit $$bad

# ---------------------------------------------------------------- test
# Builds every unit bench and the top-level bench (both parameter sets), runs
# the lists in tests/cases/ and prints one "N passed, N failed" line.
test:
	BUILD=$(BUILD) JOBS=$(JOBS) VERILATOR=$(VERILATOR) bash tests/run_tests.sh

# ---------------------------------------------------------------- elab
# Yosys through read_slang at both parameter sets: no latch, no combinational
# loop, no undriven or multiply driven net (check -assert fails on any).
ELAB_CHECK := hierarchy -check -top ddr_cmd_monitor; proc; flatten; opt_clean; \
              check -assert; select -assert-none t:$$dlatch t:$$adlatch t:$$dlatchsr; \
              stat
elab:
	mkdir -p $(BUILD)
	yosys -q -l $(BUILD)/elab-default.log -p 'read_slang -Irtl -f $(RTL_F); $(ELAB_CHECK)'
	yosys -q -l $(BUILD)/elab-small.log -p 'read_slang -Irtl -f $(RTL_F) -G BANKS=8 -G PEND_DEPTH=4; $(ELAB_CHECK)'
	@grep -h -E 'Number of cells|cells$$' $(BUILD)/elab-default.log | tail -n 1

# ---------------------------------------------------------------- coverage, formal, mutants
coverage:
	BUILD=$(BUILD) JOBS=$(JOBS) bash tests/coverage.sh

formal:
	BUILD=$(BUILD) bash sva/formal/run.sh

mutants:
	BUILD=$(BUILD) JOBS=$(JOBS) bash tests/mutants.sh

# ---------------------------------------------------------------- pnr
# Release only (not per landing): the stock OpenROAD flow on IHP SG13G2.
pnr:
	mkdir -p $(BUILD)/pnr
	$(MAKE) -C $(BUILD)/pnr -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/flow/config.mk \
	  DESIGN_HOME=$(CURDIR) NUM_CORES=$(JOBS) WORK_HOME=$(CURDIR)/$(BUILD)/pnr
	bash flow/report_summary.sh $(BUILD)/pnr

clean:
	rm -rf $(BUILD)
