SHELL := /bin/bash
BUILD ?= build
VERILATOR ?= verilator
PYTHON ?= python3
JOBS ?= $(shell nproc)
RTL_F := rtl/drn.f
TOPS := drn_top_large drn_top_small
SUITES := $(patsubst dv/tests/%/suite.mk,%,$(sort $(wildcard dv/tests/*/suite.mk)))
export TMPDIR := /tmp

.PHONY: all lint elab test $(addprefix test-,$(SUITES)) coverage formal mutants measure pnr clean

all: lint elab test

lint:
	@set -e; for top in $(TOPS); do \
	  echo "lint: verilator $$top"; \
	  $(VERILATOR) --lint-only -Wall -f $(RTL_F) --top-module $$top; \
	  echo "lint: slang $$top"; \
	  slang -q -f $(RTL_F) --top $$top; \
	done

elab:
	@set -e; for top in $(TOPS); do \
	  echo "elab: yosys $$top"; \
	  DRN_TOP=$$top yosys -q -l $(BUILD)/elab_$$top.log -c syn/elab.tcl; \
	done

$(BUILD):
	@mkdir -p $@

elab: | $(BUILD)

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

measure: | $(BUILD)
	@dv/scripts/run_acq_stats.sh $(BUILD)/acq_stats
	@dv/scripts/run_loop_stats.sh $(BUILD)/loop_stats

pnr: | $(BUILD)
	@syn/run_pnr.sh $(BUILD)/pnr

clean:
	rm -rf $(BUILD)
