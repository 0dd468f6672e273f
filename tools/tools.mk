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
