# top-level testbench on the simulator's Verilator front end

POPPY ?= poppy

.PHONY: sim-top

sim-top:
	@POPPY=$(POPPY) tools/run_sim.sh $(SIM_TEST) $(SIM_SEED)
