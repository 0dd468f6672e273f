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

# $(call synth_run,TOP,FILELIST,SDC,OUT_DIR,DEFINES,MARGIN_PS)
define synth_run
rm -rf $(4) && mkdir -p $(4); \
gatesyn --run-record $(4)/run.json tools/synth.tcl $(1) $(2) $(3) $(4) \
  $(SYNTH_PLATFORM) $(SYNTH_THREADS) $(6) $(5) > $(4)/synth.log 2>&1; \
status=$$?; \
grep -E '^(ERROR|Warning)|\[FLOW-04[02]\]' $(4)/synth.log; \
if grep -Eq '$(SYNTH_FINDINGS)' $(4)/synth.log; then echo "synth: findings in $(4)/synth.log"; status=1; fi; \
grep -E '\[FLOW-04[02]\]' $(4)/synth.log | sed 's/^Note: /estimate: /' >> $(4)/summary.txt; \
test $$status -eq 0
endef
