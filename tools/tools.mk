# Team tool command lines, included by the top-level Makefile

# Simulator
# The test runner takes its command line from tools/sim_$(SIMULATOR).py.
SIMULATOR := poppy

# Elaboration check
# The chip rules refuse undriven and multiply driven nets and loops, and
# --no-latches refuses latches. --portable extends those checks to logic that
# no output reads, which would otherwise be passed over. The log is searched
# as well as the exit code, so a finding that is only warned of still fails.
ELAB_FINDINGS := \[(LINT-0[0-9][0-9]|SV-226|SV-233)\]

# $(call elab_check,TOP,FILELIST,BLACKBOXES,LOG)
define elab_check
gatesyn lint --top $(1) --rules chip --no-latches --portable \
  $(addprefix --blackbox ,$(3)) -f $(2) > $(4) 2>&1; \
status=$$?; cat $(4); \
if grep -Eq '$(ELAB_FINDINGS)' $(4); then echo "elab: findings in $(4)"; status=1; fi; \
test $$status -eq 0
endef

# Versions
TOOL_VERSIONS := poppy --version; gatesyn --version; laypnr --version; eqcheck --version

# Synthesis
# tools/synth.tcl takes the top, file list, constraints, output folder,
# platform, thread count, slack margin and defines as words. The log is
# searched as well as the exit code: a constraint that failed or matched nothing (SDC-002), a
# register that no clock reaches (SDC-003) or a port without a clock
# (SDC-006) fails the run, since gatesyn only warns of them.
SYNTH_PLATFORM ?= $(FLOW_HOME)/platforms/asap7
SYNTH_THREADS  ?= $(shell nproc)
SYNTH_FINDINGS := ^ERROR:|\[SDC-00(2|3|6)\]

# $(call synth_run,TOP,FILELIST,SDC,OUT_DIR,DEFINES,MARGIN_PS[,PARAMETERS])
define synth_run
rm -rf $(4) && mkdir -p $(4); \
CBT_SYNTH_PARAMETERS='$(7)' gatesyn --run-record $(4)/run.json tools/synth.tcl $(1) $(2) $(3) $(4) \
  $(SYNTH_PLATFORM) $(SYNTH_THREADS) $(6) $(5) > $(4)/synth.log 2>&1; \
status=$$?; \
grep -E '^(ERROR|Warning)|\[FLOW-04[02]\]' $(4)/synth.log; \
if grep -Eq '$(SYNTH_FINDINGS)' $(4)/synth.log; then echo "synth: findings in $(4)/synth.log"; status=1; fi; \
grep -E '\[FLOW-04[02]\]' $(4)/synth.log | sed 's/^Note: /estimate: /' >> $(4)/summary.txt; \
test $$status -eq 0
endef

# Layout
# The OpenROAD flow runs with laypnr in place of openroad. The synthesis
# netlist and the unit constraints are copied in as the flow's own synthesis
# results, and -o tells make that they are current, so that the flow starts
# at the floorplan instead of running its own synthesis again.
PNR_EXE := $(shell command -v laypnr)

# $(call pnr_run,UNIT,CONFIG,WORK_DIR,NETLIST,SDC,TARGET,CORES)
define pnr_run
test -x "$(PNR_EXE)" || { echo "pnr: laypnr not found"; exit 1; }; \
results=$(3)/results/asap7/$(1)/base; \
mkdir -p $$results && cp $(4) $$results/1_2_yosys.v && cp $(5) $$results/1_2_yosys.sdc && \
$(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(2) UNIT=$(1) \
  WORK_HOME=$(3) PNR_NETLIST=$(4) OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(7) \
  -o $$results/1_2_yosys.v -o $$results/1_2_yosys.sdc $(6)
endef

# Equivalence
# synth.tcl writes the inner stages of synthesis when CBT_SYNTH_STAGES names a
# folder. eqcheck refuses inputs in its working folder and paths through
# links, so the job runs in the real folder with its inputs in in/. Only exit
# 0 is a proof: 1 is a difference and 2 is no answer, which can hide a fault.
EQ_LIBS = $(addprefix $(realpath $(SYNTH_PLATFORM))/lib/NLDM/asap7sc7p5t_,AO_RVT_SS_nldm_211120.lib.gz \
  INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib \
  SIMPLE_RVT_SS_nldm_211120.lib.gz)
EQ_BUDGET_S ?= 1800

# $(call equivalence_run,TOP,FILELIST,DEFINES,NETLIST,STAGES,MACRO_LIBS,DIR[,PARAMETERS])
define equivalence_run
rm -rf $(7) && mkdir -p $(7)/in && dir=$$(realpath $(7)) && \
cp $(4) $$dir/in/net.v && cp -r $(5) $$dir/in/stages && \
gatesyn ref --top $(1) $(addprefix --lib ,$(6)) $(addprefix -D ,$(3)) $(addprefix -G ,$(8)) -f $(2) \
  -o $$dir/in/ref.v --findings $$dir/in/findings.txt > $$dir/ref.log 2>&1 || \
  { cat $$dir/ref.log; echo "eqcheck: no reference for $(1)"; exit 1; }; \
{ echo "input_paths:"; \
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
  echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
  echo "verilog_design1_top: '$(1)'"; \
  echo "verilog_design2_top: '$(1)'"; \
  echo "liberty_files: [$$(echo $(EQ_LIBS) $(6) | sed 's/ /, /g')]"; \
  echo "mode: replace"; \
  echo "golden_x: free"; \
  echo "coarse_cells: true"; \
  echo "clock: ['clk']"; \
  echo "hints: ['in/stages']"; \
  echo "report_json: eqcheck.json"; \
  echo "budget_wall_s: $(EQ_BUDGET_S)"; } > $$dir/job.yaml && \
cd $$dir && eqcheck --config job.yaml > eqcheck.log 2>&1; \
status=$$?; tail -5 $$dir/eqcheck.log; \
echo "eqcheck: $(1) exit $$status" | tee $$dir/result.txt; \
test $$status -eq 0
endef
