# Chubut-RS build flow

include tools/tools.mk

SHELL := /bin/bash

# Shipped builds, each rtl/NAME.f with top module NAME. The test-pattern
# modules are in cbt_top and are kept as builds of their own as well, which
# lints and elaborates each one alone at little cost.
BUILDS     ?= cbt_top cbt_tp_load cbt_tp_delta cbt_tp_patterns cbt_tp_collect cbt_tp_release cbt_tp
# Bound checkers of a build: rtl/NAME_sva.f where it exists, else rtl/sva.f
ASSERTIONS := rtl/sva.f
build_sva   = $$(if [ -f rtl/$$build\_sva.f ]; then echo rtl/$$build\_sva.f; else echo $(ASSERTIONS); fi)
WAIVERS    := $(wildcard rtl/lint.vlt)

# Clock gate wrappers hold an intended latch, so elab keeps them as black boxes
CLOCK_GATES ?=

# Test settings
SIM   ?= $(SIMULATOR)
SUITE ?=
TESTS ?=
SEED  ?= 1
JOBS  ?= $(shell nproc)
JOBS_FILE ?=
WAVES ?=
COVERAGE ?=
# ci: the per-commit counts of make test; full: the release counts of make regress
SIZE  ?= ci

# Python environment for the testbench
PYTHON3 ?= python3
VENV    ?= build/venv
PYTHON  := $(VENV)/bin/python

# slang options
# Unused signals, ports and parameters and mixed widths in arithmetic are
# Verilator's -Wall checks, with their waivers in rtl/lint.vlt. slang keeps its
# default and extra groups, all of them as errors.
SLANG_OPTS := -Wextra -Werror --error-limit=0

.PHONY: all help venv test regress lint lint-verilator lint-slang elab versions clean

all: lint test elab

help:
	@echo "make lint    Verilator -Wall and slang on each shipped build with its assertions"
	@echo "make test    every cocotb suite on the simulator at the CI size"
	@echo "             (SIM=verilator, SUITE=a,b, TESTS=regex, SEED=n, JOBS=n, WAVES=1, COVERAGE=1,"
	@echo "             JOBS_FILE=path whose number, once written, replaces JOBS, SIZE=full)"
	@echo "make regress every cocotb suite at the full size, the release run (same options)"
	@echo "make elab    synthesis elaboration check for latches, loops and undriven or multiply driven nets"
	@echo "make formal  SymbiYosys proofs of the reorder buffer, escalation scheduler, assigner, output DMA order and decoding bound"
	@echo "make coverage  line and branch coverage under Verilator, scored against 90%, and the cover points"
	@echo "             (COV_ALL=1: also the suites it leaves out, checked to add nothing)"
	@echo "make synth   synthesis for ASAP7 at the slow corner"
	@echo "make gls     the synthesized netlist in the simulator from unknown state (TESTS=regex)"
	@echo "make pnr UNIT=name  synthesis, layout through the GDS merge, report check and equivalence of one unit"
	@echo "make equivalence UNIT=name  the unit's final netlist proven equal to its RTL"
	@echo "make venv    Python environment in $(VENV)"
	@echo "make rescue-block  use case 1 on the block, 4,000 words (RESCUE_TESTS=, RESCUE_BETA=, RESCUE_LOCK_LOSS=1, RESCUE_WORDS=, RESCUE_TIMEOUT=s)"
	@echo "make placement     random escalation placement at line rate, 1,000 computed trials"
	@echo "make erasure-study release rules near ERASE_MAX with unflagged wrong symbols, in the model (STUDY_JOBS=2)"

venv: $(VENV)/.installed

$(VENV)/.installed: dv/requirements.txt
	$(PYTHON3) -m venv $(VENV)
	$(PYTHON) -m pip install --quiet --disable-pip-version-check -r dv/requirements.txt
	touch $@

test: venv
	$(PYTHON) dv/run.py --sim $(SIM) --seed $(SEED) --jobs $(JOBS) \
	  $(if $(SUITE),--suite $(SUITE)) $(if $(TESTS),--tests '$(TESTS)') \
	  $(if $(WAVES),--waves) $(if $(COVERAGE),--coverage) $(if $(JOBS_FILE),--jobs-file $(JOBS_FILE)) \
	  --size $(SIZE)

regress:
	$(MAKE) --no-print-directory test SIZE=full

lint: lint-verilator lint-slang

# The RTL alone first, then with the bound checkers. A reset that a checker
# samples in disable iff shows up as SYNCASYNCNET only in the second pass,
# where rtl/lint.vlt waives it for the checkers.
lint-verilator: $(addprefix rtl/,$(addsuffix .f,$(BUILDS))) $(ASSERTIONS)
	@set -e; for build in $(BUILDS); do \
	  echo "verilator lint: $$build"; \
	  verilator --lint-only --quiet -Wall --top-module $$build $(WAIVERS) -f rtl/$$build.f; \
	  echo "verilator lint: $$build with assertions"; \
	  verilator --lint-only --quiet -Wall --top-module $$build $(WAIVERS) -f rtl/$$build.f -f $(build_sva); \
	done

lint-slang: $(addprefix rtl/,$(addsuffix .f,$(BUILDS))) $(ASSERTIONS)
	@set -e; for build in $(BUILDS); do \
	  echo "slang: $$build with assertions"; \
	  slang --top $$build $(SLANG_OPTS) -f rtl/$$build.f -f $(build_sva); \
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

# Gate-level simulation
# The synthesized netlist with the kit's cell models and the testbench's SRAM
# macro models, from unknown state, outside CI. The netlist is synthesized
# again only when it is missing or older than the RTL, constraints or script.
GLS_NETLIST ?= $(SYNTH_DIR)/$(SYNTH_TOP).v
GLS_THREADS ?= 2
GLS_SOURCES := $(shell grep -v '^[+/\#]' $(SYNTH_FILELIST) 2>/dev/null)

.PHONY: gls

$(GLS_NETLIST): $(SYNTH_FILELIST) $(SYNTH_SDC) $(GLS_SOURCES) tools/synth.tcl
	@$(MAKE) --no-print-directory synth
	@test -s $@

gls: venv $(GLS_NETLIST)
	@start=$$(date +%s); \
	CBT_GLS_NETLIST=$(abspath $(GLS_NETLIST)) $(PYTHON) dv/run.py --sim $(SIM) --seed $(SEED) --jobs 1 \
	  --threads $(GLS_THREADS) --size full --suite gls $(if $(TESTS),--tests '$(TESTS)'); \
	status=$$?; echo "gls: $$(( $$(date +%s) - start )) s wall time"; exit $$status

# Soft-pass model rescue figures (RS(40,32), 4,000 words), outside CI
.PHONY: rescue

rescue: venv
	PYTHONPATH=dv $(PYTHON) dv/model/rescue_run.py --words $(RESCUE_WORDS) $(if $(RESCUE_LOCK_LOSS),--lock-loss)

# Randomly placed escalations at line rate (design review DR-12), computed
# from the engine times measured by the engine suite, outside CI
.PHONY: placement

placement: venv
	PYTHONPATH=dv $(PYTHON) dv/model/placement_run.py

# Release rules for words near ERASE_MAX with unflagged wrong symbols, the
# specified ones against three candidates, in the model, outside CI
.PHONY: erasure-study

STUDY_JOBS ?= 2

erasure-study: venv
	$(PYTHON) dv/model/erasure_release_study.py --jobs $(STUDY_JOBS)

# Use case 1 on the block at full size, every record and slot against the
# model, outside CI. RESCUE_TESTS=test_rescue_rs40_32_list_size_1 runs list
# size 1, test_rescue_rs40_32_fallback_only the test-pattern fallback alone
# (list size 0, TP_ETA 4) and test_rescue_rs40_32_engines_then_fallback the
# engines at list size 4 with TP_ETA 4. RESCUE_BETA=64 runs the rescue
# profile with the extrinsic output on at that BETA, every slot against the model.
# RESCUE_LOCK_LOSS=1 runs the same words with lock-loss bursts on an ERASE_EN
# profile instead, here and in make rescue.
RESCUE_WORDS     ?= 4000
RESCUE_LOCK_LOSS ?=
RESCUE_TESTS     ?= $(if $(RESCUE_LOCK_LOSS),test_rescue_rs40_32_lock_loss,test_rescue_rs40_32$$)
RESCUE_BETA      ?=
RESCUE_TIMEOUT   ?= 43200
RESCUE_THREADS   ?= 1

.PHONY: rescue-block

rescue-block: venv
	CBT_RESCUE_WORDS=$(RESCUE_WORDS) CBT_RESCUE_BETA=$(RESCUE_BETA) $(PYTHON) dv/run.py --sim $(SIM) --seed $(SEED) --jobs 1 --threads $(RESCUE_THREADS) --size full \
	  --suite top_soft --tests '$(if $(RESCUE_TESTS),$(RESCUE_TESTS),test_rescue_rs40_32)' --timeout $(RESCUE_TIMEOUT)

# Coverage
# Line and branch coverage of the shipped RTL over the Verilator suites that
# compile part of it, scored against dv/rtl_coverage/exclusions.txt, and the
# cover points of the top-level suites, every bin to be hit. Reports go to
# COV_DIR. The run takes only the suites and tests that reach something no
# other one does: LEFT_OUT in dv/rtl_coverage/report.py lists the suites it
# leaves out, and FILTERED the suites it cuts to a few tests, which run in a
# second pass. COV_ALL=1 then runs the left-out suites and the other tests of
# the filtered ones, and fails if any of them reaches a point or bin that the
# run missed.
COV_DIR ?= build/coverage
COV_ALL ?=

.PHONY: coverage

# cocotb reads COVERAGE from the environment as its own switch for Python
# coverage, so COCOTB_USER_COVERAGE=0 turns that off for the suites. The
# report runs even after a failed test, so the figures are always printed.
# The filtered runs are copied aside before COV_ALL runs those suites again.
coverage: venv
	@mkdir -p $(COV_DIR) && touch $(COV_DIR)/run.stamp
	@suites=$$($(PYTHON) dv/rtl_coverage/report.py --list suites) && filtered=$$($(PYTHON) dv/rtl_coverage/report.py --list filtered) && \
	tests=$$($(PYTHON) dv/rtl_coverage/report.py --list tests) && rest=$$($(PYTHON) dv/rtl_coverage/report.py --list rest) && \
	rest_tests=$$($(PYTHON) dv/rtl_coverage/report.py --list rest-tests) || exit 1; \
	status=0; \
	COCOTB_USER_COVERAGE=0 $(MAKE) --no-print-directory test SIM=verilator COVERAGE=1 SUITE=$$suites TESTS= || status=1; \
	if [ -n "$$filtered" ]; then \
	  COCOTB_USER_COVERAGE=0 $(MAKE) --no-print-directory test SIM=verilator COVERAGE=1 SUITE=$$filtered TESTS="$$tests" || status=1; \
	fi; \
	if [ -n "$(COV_ALL)" ]; then \
	  $(PYTHON) dv/rtl_coverage/report.py --keep-selection --out $(COV_DIR) --since $(COV_DIR)/run.stamp || status=1; \
	  COCOTB_USER_COVERAGE=0 $(MAKE) --no-print-directory test SIM=verilator COVERAGE=1 SUITE=$$rest TESTS="$$rest_tests" || status=1; \
	fi; \
	$(PYTHON) dv/rtl_coverage/report.py --out $(COV_DIR) --since $(COV_DIR)/run.stamp $(if $(COV_ALL),--all) || status=1; \
	exit $$status

# Formal proofs
# SymbiYosys on the reorder buffer at small depths, the escalation scheduler
# with two engines and a queue of eight, the multiplicity assigner with
# constrained commands, the output DMA's write order at small sizes, and the
# decoding bound and erasure limit of the Chien stage and correction stream,
# with the harnesses in dv/formal. Until cbt_rob takes
# its depth as a parameter, its proofs run on a copy patched by
# dv/formal/cbt_rob_depth.patch. A task is UNIT:TASK, or a cbt_rob task
# alone. Every task must end PASS, so a failed, undecided or missing proof,
# or a missing tool, fails the target. formal-faults plants the faults of
# dv/formal/faults.csv and fails unless each is caught.
FORMAL_DIR   ?= build/formal
FORMAL_TASKS ?= cbt_rob:prove_depth2 cbt_rob:prove_depth4 cbt_rob:cover_depth4 \
  cbt_esc_sched:prove cbt_esc_sched:cover cbt_mult_assign:prove_capacity cbt_out_dma:prove_order \
  cbt_out_dma:one_record cbt_chien:prove cbt_correct:prove
FORMAL_TOOLS := sby yosys yices-smt2 bitwuzla
FORMAL_SRC   := rtl/cbt_pkg.sv rtl/cbt_tp_pkg.sv rtl/cbt_rob.sv rtl/cbt_esc_sched.sv rtl/cbt_soft_pkg.sv \
  rtl/cbt_mult_queue.sv rtl/cbt_mult_limit.sv rtl/cbt_mult_assign.sv \
  rtl/cbt_fifo.sv rtl/cbt_reg_slice.sv rtl/cbt_ram_1r1w.sv rtl/cbt_dma_pack.sv \
  rtl/cbt_ext_pack.sv rtl/cbt_ext_queue.sv rtl/cbt_seq_window.sv rtl/cbt_out_dma.sv \
  rtl/cbt_gf_pkg.sv rtl/cbt_gf_mul.sv rtl/cbt_ram_sp.sv rtl/cbt_hard_buf.sv rtl/cbt_extrinsic.sv \
  rtl/cbt_correct_decide.sv rtl/cbt_correct.sv rtl/cbt_gf_inv.sv rtl/cbt_chien.sv \
  dv/formal/cbt_rob_formal.sv dv/formal/cbt_esc_sched_formal.sv dv/formal/cbt_mult_assign_formal.sv \
  dv/formal/cbt_out_dma_formal.sv dv/formal/cbt_correct_formal.sv \
  dv/formal/cbt_chien_formal.sv \
  rtl/cbt_kes_pe.sv rtl/cbt_kes.sv rtl/cbt_tp_load.sv rtl/cbt_tp_delta.sv rtl/cbt_tp_patterns.sv \
  rtl/cbt_tp_collect.sv rtl/cbt_tp_release.sv rtl/cbt_tp.sv dv/formal/cbt_tp_formal.sv

.PHONY: formal formal-faults formal-src

formal-src:
	@for tool in $(FORMAL_TOOLS); do \
	  command -v $$tool > /dev/null || { echo "formal: $$tool not found"; exit 1; }; \
	done
	@rm -rf $(FORMAL_DIR)/src && mkdir -p $(FORMAL_DIR)/src
	@cp $(FORMAL_SRC) $(FORMAL_DIR)/src/
	@cp dv/formal/*.sby $(FORMAL_DIR)/
	@if ! grep -q 'parameter int unsigned DEPTH' $(FORMAL_DIR)/src/cbt_rob.sv; then \
	  patch -s $(FORMAL_DIR)/src/cbt_rob.sv dv/formal/cbt_rob_depth.patch || exit 1; \
	fi

formal: formal-src
	@cd $(FORMAL_DIR) && status=0; total=$$(date +%s); for entry in $(FORMAL_TASKS); do \
	  case $$entry in *:*) unit=$${entry%%:*}; task=$${entry#*:};; *) unit=cbt_rob; task=$$entry;; esac; \
	  start=$$(date +%s); \
	  sby -f $$unit.sby $$task > $$unit.$$task.log 2>&1; \
	  result=$$(grep -oE 'DONE \([A-Z]+' $$unit.$$task.log | tail -1 | cut -c7-); \
	  echo "formal: $$unit $$task $${result:-ERROR} in $$(( $$(date +%s) - start )) s"; \
	  grep -E 'failed assertion|unreached cover|ERROR' $$unit.$$task.log; \
	  if [ "$$result" != PASS ]; then status=1; fi; \
	done; echo "formal: all tasks in $$(( $$(date +%s) - total )) s"; exit $$status

formal-faults: formal-src
	$(PYTHON3) dv/formal/faults.py --work $(FORMAL_DIR) $(if $(FAULT_UNITS),$(addprefix --unit ,$(FAULT_UNITS)))

# Layout
# One unit at a time, from syn/pnr/config.mk and syn/pnr/cbt_unit.sdc, through
# the flow's last stage and the GDS merge. Synthesis wraps the unit
# constraints in synth_ideal_clock.sdc and synth_reset_cut.sdc. Layout leaves
# both out, so that the ports are timed from the clock tree and recovery and
# removal are checked.
UNIT         ?= cbt_syndrome
PNR_FILELIST ?= rtl/cbt_top.f
PNR_DIR      ?= build/pnr/$(UNIT)
PNR_CORES    ?= 4
PNR_MACRO_LIBS = $(foreach m,$(UNIT_MACROS),$(realpath $(SYNTH_PLATFORM)/lib/NLDM/$(m).lib))
PNR_RESULTS   = $(PNR_DIR)/flow/results/asap7/$(UNIT)/base

.PHONY: pnr pnr-synth pnr-route pnr-check equivalence

include syn/pnr/macros.mk
include syn/pnr/parameters.mk

pnr:
	$(MAKE) --no-print-directory pnr-synth
	$(MAKE) --no-print-directory pnr-route
	$(MAKE) --no-print-directory equivalence; status=$$?; \
	$(MAKE) --no-print-directory pnr-check && test $$status -eq 0

pnr-synth: $(PNR_FILELIST) syn/pnr/cbt_unit.sdc syn/pnr/synth_ideal_clock.sdc syn/pnr/synth_reset_cut.sdc
	@mkdir -p $(PNR_DIR)
	cat syn/pnr/synth_ideal_clock.sdc syn/pnr/cbt_unit.sdc syn/pnr/synth_reset_cut.sdc > $(PNR_DIR)/synth.sdc
	@export CBT_SYNTH_STAGES=$(abspath $(PNR_DIR)/stages); rm -rf $$CBT_SYNTH_STAGES; \
	$(call synth_run,$(UNIT),$(PNR_FILELIST),$(PNR_DIR)/synth.sdc,$(PNR_DIR)/synth,$(SYNTH_DEFINES),$(SYNTH_MARGIN_PS),$(UNIT_PARAMETERS))
	@cat $(PNR_DIR)/synth/summary.txt

pnr-route:
	rm -rf $(PNR_DIR)/flow
	@start=$$(date +%s); \
	$(call pnr_run,$(UNIT),$(abspath syn/pnr/config.mk),$(abspath $(PNR_DIR)/flow),$(abspath $(PNR_DIR)/synth/$(UNIT).v),$(abspath syn/pnr/cbt_unit.sdc),finish,$(PNR_CORES)); \
	status=$$?; echo "flow_seconds $$(( $$(date +%s) - start ))" > $(PNR_DIR)/flow_time.txt; exit $$status

pnr-check:
	$(PYTHON3) syn/pnr/check_reports.py $(PNR_DIR) $(UNIT)

equivalence:
	@test $(words $(PNR_MACRO_LIBS)) -eq $(words $(UNIT_MACROS)) || \
	  { echo "equivalence: a macro library of $(UNIT) is missing"; exit 1; }
	@$(call equivalence_run,$(UNIT),$(PNR_FILELIST),$(SYNTH_DEFINES),$(PNR_RESULTS)/6_final.v,$(PNR_DIR)/stages,$(PNR_MACRO_LIBS),$(PNR_DIR)/equivalence,$(UNIT_PARAMETERS))
