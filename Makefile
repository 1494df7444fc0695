SHELL := /bin/bash
BUILD ?= build
VERILATOR ?= verilator
PYTHON ?= python3
JOBS ?= $(shell nproc)
RTL_F := rtl/drn.f
TOPS := drn_top_large drn_top_small drn_top_gate
ALL_SUITES := $(patsubst dv/tests/%/suite.mk,%,$(sort $(wildcard dv/tests/*/suite.mk)))
# longest single runs first, then the groups of acq, so the parallel test run ends with the short suites
LONG_SUITES := top_e2e top_large acq_cycles top_dr acq top_trk top_sideband top_queue top_ctl top_msg ldpc trk
SUITES := $(foreach suite,$(LONG_SUITES),$(filter $(suite),$(ALL_SUITES))) $(filter-out $(LONG_SUITES),$(ALL_SUITES))
export TMPDIR := /tmp
# suites and mutant copies share one compiler cache, keyed on paths relative to each build
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR ?= /
export CCACHE_NOHASHDIR ?= 1

.PHONY: all lint elab test $(addprefix test-,$(SUITES)) coverage formal mutants measure synth synth-small synth-engine pnr clean $(addprefix lint-,$(TOPS)) $(addprefix elab-,$(TOPS))

all: lint elab test

lint: $(addprefix lint-,$(TOPS))

$(addprefix lint-,$(TOPS)): lint-%:
	@echo "lint: verilator $*"
	@$(VERILATOR) --lint-only -Wall -f $(RTL_F) --top-module $*
	@echo "lint: slang $*"
	@slang -q -f $(RTL_F) --top $*

elab: $(addprefix elab-,$(TOPS))

$(addprefix elab-,$(TOPS)): elab-%: | $(BUILD)
	@echo "elab: yosys $*"
	@DRN_TOP=$* yosys -q -l $(BUILD)/elab_$*.log -c syn/elab.tcl

$(BUILD):
	@mkdir -p $@

test: | $(BUILD)
	@dv/scripts/run_tests.sh $(BUILD)/test $(SUITES)

$(addprefix test-,$(SUITES)): test-%: | $(BUILD)
	@dv/scripts/run_tests.sh $(BUILD)/test $*

coverage: | $(BUILD)
	@dv/scripts/run_coverage.sh $(BUILD)/coverage $(SUITES)

formal: | $(BUILD)
	@dv/scripts/run_formal.sh $(BUILD)/formal

mutants: | $(BUILD)
	@dv/scripts/run_mutants.sh $(BUILD)/mutants

# every statistic runs, and the target fails when any of them misses
measure: | $(BUILD)
	@status=0; \
	dv/scripts/run_acq_stats.sh $(BUILD)/acq_stats || status=1; \
	dv/scripts/run_loop_stats.sh $(BUILD)/loop_stats || status=1; \
	dv/scripts/run_ldpc_fer.sh $(BUILD)/ldpc_fer || status=1; \
	exit $$status

synth: | $(BUILD)
	@syn/run_synth.sh $(BUILD)/synth drn_top_large

synth-small: | $(BUILD)
	@syn/run_synth.sh $(BUILD)/synth drn_top_small

# one correlator engine alone
synth-engine: | $(BUILD)
	@syn/run_synth.sh $(BUILD)/synth drn_corr_engine

pnr: | $(BUILD)
	@syn/run_pnr.sh $(BUILD)/pnr

.PHONY: synth-gate gate-reset gate-sim gate-sim-rtl
GATE_NETLIST ?= $(BUILD)/synth/drn_top_gate/drn_top_gate.v

synth-gate: | $(BUILD)
	@syn/run_synth.sh $(BUILD)/synth drn_top_gate

gate-reset: | $(BUILD)
	@dv/gate/run_reset.sh $(BUILD)/gate $(GATE_NETLIST)

gate-sim: | $(BUILD)
	@dv/gate/run_sim.sh $(BUILD)/gate $(GATE_NETLIST)

gate-sim-rtl: | $(BUILD)
	@dv/gate/run_sim.sh $(BUILD)/gate rtl

clean:
	rm -rf $(BUILD)
