# Chubut-RS build flow

include tools/tools.mk

SHELL := /bin/bash

# Shipped builds, each rtl/NAME.f with top module NAME
BUILDS     ?= cbt_top
ASSERTIONS := rtl/sva.f
WAIVERS    := $(wildcard rtl/lint.vlt)

# Clock gate wrappers hold an intended latch, so elab keeps them as black boxes
CLOCK_GATES ?=

# Test settings
SIM   ?= $(SIMULATOR)
SUITE ?=
TESTS ?=
SEED  ?= 1
JOBS  ?= $(shell nproc)
WAVES ?=
COVERAGE ?=

# Python environment for the testbench
PYTHON3 ?= python3
VENV    ?= build/venv
PYTHON  := $(VENV)/bin/python

# slang options
# Unused signals, ports and parameters and mixed widths in arithmetic are
# Verilator's -Wall checks, with their waivers in rtl/lint.vlt. slang keeps its
# default and extra groups, all of them as errors.
SLANG_OPTS := -Wextra -Werror --error-limit=0

.PHONY: all help venv test lint lint-verilator lint-slang elab versions clean

all: lint test elab

help:
	@echo "make lint    Verilator -Wall and slang on each shipped build with its assertions"
	@echo "make test    every cocotb suite on the simulator"
	@echo "             (SIM=verilator, SUITE=a,b, TESTS=regex, SEED=n, JOBS=n, WAVES=1, COVERAGE=1)"
	@echo "make elab    synthesis elaboration check for latches, loops and undriven or multiply driven nets"
	@echo "make formal  SymbiYosys proofs of the reorder buffer at small depths"
	@echo "make coverage  line and branch coverage under Verilator, scored against 90%"
	@echo "make synth   synthesis for ASAP7 at the slow corner"
	@echo "make venv    Python environment in $(VENV)"
	@echo "make rescue-block  use case 1 on the block, 4,000 words (RESCUE_TESTS=, RESCUE_TIMEOUT=s)"
	@echo "make placement     random escalation placement at line rate, 1,000 computed trials"

venv: $(VENV)/.installed

$(VENV)/.installed: dv/requirements.txt
	$(PYTHON3) -m venv $(VENV)
	$(PYTHON) -m pip install --quiet --disable-pip-version-check -r dv/requirements.txt
	touch $@

test: venv
	$(PYTHON) dv/run.py --sim $(SIM) --seed $(SEED) --jobs $(JOBS) \
	  $(if $(SUITE),--suite $(SUITE)) $(if $(TESTS),--tests '$(TESTS)') \
	  $(if $(WAVES),--waves) $(if $(COVERAGE),--coverage)

lint: lint-verilator lint-slang

# The RTL alone first, then with the bound checkers. A reset that a checker
# samples in disable iff shows up as SYNCASYNCNET only in the second pass,
# where rtl/lint.vlt waives it for the checkers.
lint-verilator: $(addprefix rtl/,$(addsuffix .f,$(BUILDS))) $(ASSERTIONS)
	@set -e; for build in $(BUILDS); do \
	  echo "verilator lint: $$build"; \
	  verilator --lint-only --quiet -Wall --top-module $$build $(WAIVERS) -f rtl/$$build.f; \
	  echo "verilator lint: $$build with assertions"; \
	  verilator --lint-only --quiet -Wall --top-module $$build $(WAIVERS) -f rtl/$$build.f -f $(ASSERTIONS); \
	done

lint-slang: $(addprefix rtl/,$(addsuffix .f,$(BUILDS))) $(ASSERTIONS)
	@set -e; for build in $(BUILDS); do \
	  echo "slang: $$build with assertions"; \
	  slang --top $$build $(SLANG_OPTS) -f rtl/$$build.f -f $(ASSERTIONS); \
	done

elab: $(addprefix rtl/,$(addsuffix .f,$(BUILDS)))
	@mkdir -p build/elab
	@set -e; for build in $(BUILDS); do \
	  echo "elab: $$build"; \
	  $(call elab_check,$$build,rtl/$$build.f,$(CLOCK_GATES),build/elab/$$build.log); \
	done

versions:
	@$(TOOL_VERSIONS); verilator --version; slang --version | head -1

rtl/%.f:
	@echo "$@ is missing: the file list of this build has not been written" >&2
	@exit 1

clean:
	rm -rf build/$(SIMULATOR) build/verilator build/elab

# Mutation testing
# Deliberate one-line faults from dv/mutants/table.csv, each planted in its own
# copy of the RTL under build/mutants. mutants runs the units listed in
# dv/mutants/units_in_ci.txt, mutants-all every row.
.PHONY: mutants mutants-all

mutants: venv
	$(PYTHON) dv/mutants/run.py --ci --sim $(SIM) --seed $(SEED) --jobs $(JOBS)

mutants-all: venv
	$(PYTHON) dv/mutants/run.py --sim $(SIM) --seed $(SEED) --jobs $(JOBS)

# Synthesis
# The full-size build for ASAP7 at the slow corner, with the RAM wrappers on
# the SRAM macros. Netlist, reports and synth.log go to SYNTH_DIR.
SYNTH_TOP      ?= cbt_top
SYNTH_FILELIST ?= rtl/$(SYNTH_TOP).f
SYNTH_SDC      ?= syn/$(SYNTH_TOP).sdc
SYNTH_DIR      ?= build/synth/$(SYNTH_TOP)
SYNTH_DEFINES  ?= CBT_SRAM_MACROS
# Setup slack aimed at after synthesis, 10% of the 3,125 ps period. Every
# endpoint below it is listed in SYNTH_DIR/margin.txt.
SYNTH_MARGIN_PS ?= 312

.PHONY: synth

synth: $(SYNTH_FILELIST) $(SYNTH_SDC)
	@echo "synth: $(SYNTH_TOP) into $(SYNTH_DIR)"
	@$(call synth_run,$(SYNTH_TOP),$(SYNTH_FILELIST),$(SYNTH_SDC),$(SYNTH_DIR),$(SYNTH_DEFINES),$(SYNTH_MARGIN_PS))
	@test -s $(SYNTH_DIR)/paths.txt && test -f $(SYNTH_DIR)/unconstrained.txt
	@test -s $(SYNTH_DIR)/margin.txt && test -s $(SYNTH_DIR)/units.txt && test -s $(SYNTH_DIR)/flops.txt
	@test -s $(SYNTH_DIR)/ports.txt
	@cat $(SYNTH_DIR)/summary.txt

# Soft-pass model rescue figures (RS(40,32), 4,000 words), outside CI
.PHONY: rescue

rescue: venv
	PYTHONPATH=dv $(PYTHON) dv/model/rescue_run.py

# Randomly placed escalations at line rate (design review DR-12), computed
# from the engine times measured by the engine suite, outside CI
.PHONY: placement

placement: venv
	PYTHONPATH=dv $(PYTHON) dv/model/placement_run.py

# Use case 1 on the block at full size, every record and slot against the
# model, outside CI. RESCUE_TESTS=test_rescue_rs40_32_list_size_1 runs list
# size 1, and an empty RESCUE_TESTS runs both.
RESCUE_TESTS   ?= test_rescue_rs40_32$$
RESCUE_TIMEOUT ?= 43200
RESCUE_THREADS ?= 1

.PHONY: rescue-block

rescue-block: venv
	CBT_RESCUE_WORDS=4000 $(PYTHON) dv/run.py --sim $(SIM) --seed $(SEED) --jobs 1 --threads $(RESCUE_THREADS) \
	  --suite top_soft --tests '$(if $(RESCUE_TESTS),$(RESCUE_TESTS),test_rescue_rs40_32)' --timeout $(RESCUE_TIMEOUT)

# Coverage
# Line and branch coverage of the shipped RTL over every Verilator suite that
# compiles part of it, scored against dv/rtl_coverage/exclusions.txt, and the
# top suite's cover points. Reports go to COV_DIR.
COV_DIR ?= build/coverage

.PHONY: coverage

# cocotb reads COVERAGE from the environment as its own switch for Python
# coverage, so COCOTB_USER_COVERAGE=0 turns that off for the suites. The
# report runs even after a failed test, so the figures are always printed.
coverage: venv
	@mkdir -p $(COV_DIR) && touch $(COV_DIR)/run.stamp
	@suites=$$($(PYTHON) dv/rtl_coverage/report.py --list-suites) || exit 1; \
	COCOTB_USER_COVERAGE=0 $(MAKE) --no-print-directory test SIM=verilator COVERAGE=1 SUITE=$$suites TESTS=; \
	status=$$?; \
	$(PYTHON) dv/rtl_coverage/report.py --out $(COV_DIR) --since $(COV_DIR)/run.stamp || status=1; \
	exit $$status

# Formal proofs
# SymbiYosys on the reorder buffer at small depths, with the harness in
# dv/formal. Until cbt_rob takes its depth as a parameter, the proofs run on
# a copy patched by dv/formal/cbt_rob_depth.patch. Every task must end PASS,
# so a failed, undecided or missing proof fails the target. formal-faults
# plants the faults of dv/formal/faults.csv and fails unless each is caught.
FORMAL_DIR   ?= build/formal
FORMAL_TASKS ?= prove_depth2 prove_depth4 cover_depth4

.PHONY: formal formal-faults formal-src

formal-src:
	@rm -rf $(FORMAL_DIR)/src && mkdir -p $(FORMAL_DIR)/src
	@cp rtl/cbt_pkg.sv rtl/cbt_rob.sv dv/formal/cbt_rob_formal.sv $(FORMAL_DIR)/src/
	@cp dv/formal/cbt_rob.sby $(FORMAL_DIR)/
	@if ! grep -q 'parameter int unsigned DEPTH' $(FORMAL_DIR)/src/cbt_rob.sv; then \
	  patch -s $(FORMAL_DIR)/src/cbt_rob.sv dv/formal/cbt_rob_depth.patch || exit 1; \
	fi

formal: formal-src
	@cd $(FORMAL_DIR) && status=0; for task in $(FORMAL_TASKS); do \
	  start=$$(date +%s); \
	  sby -f cbt_rob.sby $$task > $$task.log 2>&1; \
	  result=$$(grep -oE 'DONE \([A-Z]+' $$task.log | tail -1 | cut -c7-); \
	  echo "formal: $$task $${result:-ERROR} in $$(( $$(date +%s) - start )) s"; \
	  grep -E 'failed assertion|unreached cover|ERROR' $$task.log; \
	  if [ "$$result" != PASS ]; then status=1; fi; \
	done; exit $$status

formal-faults: formal-src
	$(PYTHON3) dv/formal/faults.py --work $(FORMAL_DIR)
