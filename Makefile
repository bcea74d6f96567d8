# Grudziadz-FLL build and test entry points

SHELL := /bin/bash
BUILD ?= build
JOBS ?= $(shell nproc)
VERILATOR ?= verilator
PYTHON ?= python3

# Verilator settings shared by every testbench
# The per-cycle code is compiled at -O1 and the run-once code (constructors,
# initial values, coverage tables) at -O0. The run-once code is over a quarter
# of the C++ of the top-level build and gains nothing from optimization.
VMAKEFLAGS := OPT_FAST=-O1 OPT_SLOW=-O0
VFLAGS := --binary --timing --assert -O2 -Wno-fatal --x-initial unique --x-assign unique \
	-Wno-UNUSEDPARAM -Wno-UNOPTFLAT $(addprefix -MAKEFLAGS ,$(VMAKEFLAGS)) +incdir+rtl/include
VRUN := +verilator+rand+reset+2

# Every testbench is built with line, branch and user coverage, so the runs of
# make test also feed make coverage. COVERAGE=0 builds without it.
COVERAGE ?= 1
ifeq ($(COVERAGE),1)
VFLAGS += --coverage-line --coverage-user
endif
COV_DIR := $(BUILD)/coverage

# Each area adds its test names to TESTS and its own rules, and names its
# longest tests in LONG_TESTS, which are started first
TESTS :=
LONG_TESTS :=
LINT_BUILDS := $(sort $(wildcard rtl/*.f))

-include $(sort $(wildcard dv/*/tests.mk))
-include model/model.mk
-include formal/formal.mk
-include syn/synth.mk
-include syn/pnr.mk
-include syn/gls_top.mk

.PHONY: all lint test test-runs coverage elab model mutants mutants-eqy clean $(TESTS)

all: lint test elab

# LINT
# Unused parameters are waived in both tools because every module includes the
# whole set of format constants from gfl_defs.vh and uses only some of them.
LINT_WAIVERS := -Wno-UNUSEDPARAM

# Each file list in rtl/ is a shipped build whose top is the file's base name.
# Warnings fail the target in both tools.
lint:
	@if [ -z "$(LINT_BUILDS)" ]; then echo "lint: no file lists in rtl/"; exit 1; fi
	@set -e; for f in $(LINT_BUILDS); do \
	  top=$$(basename $$f .f); \
	  echo "lint: verilator -Wall $$f"; \
	  $(VERILATOR) --lint-only -Wall $(LINT_WAIVERS) -f $$f --top-module $$top; \
	  echo "lint: slang $$f"; \
	  slang -Weverything -Werror -Wno-unused-parameter --top $$top -f $$f -q; \
	done

# TEST
test-runs:
	@mkdir -p $(BUILD)/results $(COV_DIR)
	@rm -f $(BUILD)/results/* $(COV_DIR)/*.dat
	-@$(MAKE) -k -j$(JOBS) --no-print-directory $(filter $(LONG_TESTS),$(TESTS)) $(filter-out $(LONG_TESTS),$(TESTS))

test: test-runs
	@scripts/summary.sh $(BUILD)/results $(TESTS)

# COVERAGE
# Merges the coverage files of the test runs above and checks the figures
COV_TARGET ?= 90

coverage: test-runs
	@rm -f $(COV_DIR)/merged/coverage.dat
	@mkdir -p $(COV_DIR)/merged
	@files=$$(ls $(COV_DIR)/*.dat 2>/dev/null); \
	  if [ -z "$$files" ]; then echo "coverage: no coverage files in $(COV_DIR)"; exit 1; fi; \
	  verilator_coverage --write $(COV_DIR)/merged/coverage.dat $$files >/dev/null
	@$(PYTHON) scripts/coverage_report.py --merged $(COV_DIR)/merged/coverage.dat --runs $(COV_DIR) \
	  --exclusions dv/coverage/exclusions.txt --known dv/known_failures.txt --target $(COV_TARGET) \
	  --known-misses dv/coverage/known_misses.txt \
	  --missed $(COV_DIR)/merged/missed.txt $(TESTS)

# ELABORATION CHECK
elab:
	@mkdir -p $(BUILD)/elab
	TMPDIR=/tmp yosys -q -l $(BUILD)/elab/yosys.log -s scripts/elab.ys
	@scripts/elab_check.sh $(BUILD)/elab/yosys.log

# MUTANTS
# Deliberate one-line RTL faults from dv/mutants/mutants.tsv. The rows of
# MUTANT_UNITS are each applied to their own copy of the tree and unit
# testbench. The rows of MUTANT_SCHEMA_UNITS share one copy and one top-level
# testbench build, each selected at run time with +mutant=N.
MUTANT_UNITS ?= gfl_fec_enc gfl_align gfl_rs_dec
MUTANT_SCHEMA_UNITS ?= gfl_spray gfl_replay gfl_rx_extract gfl_reseq gfl_regs gfl_link_ctrl

mutants:
	@JOBS=$(JOBS) VRUN="$(VRUN)" scripts/run_mutants.sh --schema "$(MUTANT_SCHEMA_UNITS)" $(MUTANT_UNITS)

# Equivalence proofs of waived rows, one dv/mutants/eqy/ID.eqy each
MUTANT_EQY_ROWS ?= $(sort $(basename $(notdir $(wildcard dv/mutants/eqy/M*.eqy))))

mutants-eqy:
	@BUILD=$(BUILD) JOBS=$(JOBS) dv/mutants/eqy/run_eqy.sh $(MUTANT_EQY_ROWS)

clean:
	rm -rf $(BUILD)
