# top-level testbench on the simulator's Verilator front end

POPPY ?= poppy

.PHONY: sim-top formal-sim

sim-top:
	@POPPY=$(POPPY) tools/run_sim.sh $(SIM_TEST) $(SIM_SEED)

# concurrent forms of the formal properties
formal-sim:
	@POPPY=$(POPPY) BUILD_DIR=$(BUILD)/formal_sim tools/run_formal_sim.sh

# gate-level checks of the netlist of make synth, read-only unless GATE_BUILD=rw
GATE_BUILD ?= ro

.PHONY: gate-sim gate-reset

gate-sim:
	@POPPY=$(POPPY) GATE_BUILD=$(GATE_BUILD) tools/run_gate_sim.sh $(SIM_TEST) $(SIM_SEED)

gate-reset:
	@POPPY=$(POPPY) GATE_BUILD=$(GATE_BUILD) tools/run_gate_reset.sh
