# project flow commands for the installed synthesis, simulation and equivalence tools

GATESYN ?= gatesyn

# elaboration check: no latch, combinational loop, undriven or multiply driven net
ELAB_CMD = $(GATESYN) lint --top vgd_top --rules chip --no-latches --blackbox vgd_clock_gate

# warning kinds accepted in the check's log, with their reasons in README.rst;
# prints the warnings of any other kind, and succeeds only when there are some
ELAB_ACCEPTED := SV-258
ELAB_OTHER_WARNINGS = grep -E '^Warning: \[' $(1) | grep -vE '^Warning: \[($(subst $(eval) ,|,$(strip $(ELAB_ACCEPTED))))\]'

# the flow tools of the CI targets, checked by .ci/run before it starts
.PHONY: check-flow-tools

check-flow-tools:
	@command -v $(GATESYN) >/dev/null 2>&1 || { echo "missing tool: $(GATESYN), see tools/README.rst"; exit 1; }
