# project flow commands for the installed synthesis, simulation and equivalence tools

GATESYN ?= gatesyn

# elaboration check: no latch, combinational loop, undriven or multiply driven net
ELAB_CMD = $(GATESYN) lint --top vgd_top --rules chip --no-latches --blackbox vgd_clock_gate
