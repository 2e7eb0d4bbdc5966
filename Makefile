SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c

ROOT := $(abspath .)
BUILD := $(ROOT)/build
RTL := $(ROOT)/rtl
BUILDS := ro rw

include tools/tools.mk
include dv/model/Makefile.model
include tools/synth.mk
include tools/sim.mk
include tools/pnr.mk

.DEFAULT_GOAL := all

.PHONY: all lint lint-verilator lint-slang test soak coverage elab mutants synth synth-ro synth-rw synth-units pnr pnr-unit pnr-port-budgets pnr-report pnr-equivalence pnr-equivalence-unit pnr-route-checks clean

all: lint test elab

lint: lint-verilator lint-slang

lint-verilator:
	@for b in $(BUILDS); do \
	  echo "verilator lint: vgd_$$b"; \
	  (cd $(RTL) && verilator --lint-only -Wall -F vgd_$$b.f --top-module vgd_top); \
	done

lint-slang:
	@for b in $(BUILDS); do \
	  echo "slang: vgd_$$b"; \
	  (cd $(RTL) && slang --quiet -F vgd_$$b.f --top vgd_top); \
	done

test:
	@dv/run_tests.sh

soak:
	@dv/run_soak.sh

coverage:
	@COVERAGE_DIR=$(BUILD)/coverage dv/run_coverage.sh

elab:
	@mkdir -p $(BUILD)/elab
	@for b in $(BUILDS); do \
	  echo "elaboration check: vgd_$$b"; \
	  $(ELAB_CMD) -F $(RTL)/vgd_$$b.f > $(BUILD)/elab/vgd_$$b.log 2>&1 || { cat $(BUILD)/elab/vgd_$$b.log; exit 1; }; \
	  if $(call ELAB_OTHER_WARNINGS,$(BUILD)/elab/vgd_$$b.log); then echo "elaboration check: warnings of a kind not accepted"; exit 1; fi; \
	  tail -n 3 $(BUILD)/elab/vgd_$$b.log; \
	done

mutants:
	@dv/mutants/run.sh --wall 900 --units "regs ring split sgl atc ats sub inb cpl port rcv pwr wrp"

.PHONY: formal

formal:
	@BUILD_DIR=$(BUILD)/formal dv/formal/run.sh

synth:
	$(SYNTH_CMD_RO)
	$(SYNTH_CMD_RW)

# one build alone, for the gate-level checks
synth-ro:
	$(SYNTH_CMD_RO)

synth-rw:
	$(SYNTH_CMD_RW)

synth-units:
	$(SYNTH_CMD_UNITS)

# layout of every unit of both builds, then the table; a failed unit does not stop the others
pnr:
	@failed=""; \
	for unit in $(PNR_UNITS_RO); do $(call PNR_UNIT_CMD,vgd_ro,$$unit) || failed="$$failed vgd_ro/$$unit"; done; \
	for unit in $(PNR_UNITS_RW); do $(call PNR_UNIT_CMD,vgd_rw,$$unit) || failed="$$failed vgd_rw/$$unit"; done; \
	$(MAKE) --no-print-directory pnr-report || failed="$$failed report"; \
	if [ -n "$$failed" ]; then echo "failed:$$failed"; exit 1; fi

# one unit: make pnr-unit PNR_BUILD=vgd_ro PNR_UNIT=vgd_pwr
pnr-unit:
	$(call PNR_UNIT_CMD,$(PNR_BUILD),$(PNR_UNIT))

# per-port budgets of the unit layouts from the through paths of each unit's synthesized netlist
define pnr_through
	PNR_UNIT_FOLDER=$(BUILD)/through/$(1)/$(2) $(call PNR_UNIT_CMD,$(1),$(2))
	NETLIST=$(BUILD)/through/$(1)/$(2)/synth/$(2)_unit.v TOP=$(2)_unit OUTPUT=$(BUILD)/through/$(1).$(2).txt \
	  FLOW_HOME=$(FLOW_HOME) sta -no_splash -exit syn/through_paths.tcl > $(BUILD)/through/$(1).$(2).log 2>&1

endef

pnr-port-budgets: PNR_STOP = synth
pnr-port-budgets:
	rm -rf $(BUILD)/through && mkdir -p $(BUILD)/through
	$(foreach unit,$(PNR_UNITS_RO),$(call pnr_through,vgd_ro,$(unit)))
	$(foreach unit,$(PNR_UNITS_RW),$(call pnr_through,vgd_rw,$(unit)))
	python3 syn/port_budgets.py $(RTL) $(BUILD)/through syn/vgd.sdc

pnr-report:
	@python3 pnr/report.py $(BUILD)/pnr $(addprefix vgd_ro/,$(PNR_UNITS_RO)) $(addprefix vgd_rw/,$(PNR_UNITS_RW))

# equivalence of every routed unit with its RTL; a check that does not decide fails
pnr-equivalence:
	@failed=""; \
	for unit in $(PNR_UNITS_RO); do $(call PNR_EQ_CMD,vgd_ro,$$unit) || failed="$$failed vgd_ro/$$unit"; done; \
	for unit in $(PNR_UNITS_RW); do $(call PNR_EQ_CMD,vgd_rw,$$unit) || failed="$$failed vgd_rw/$$unit"; done; \
	if [ -n "$$failed" ]; then echo "failed:$$failed"; exit 1; fi

pnr-equivalence-unit:
	$(call PNR_EQ_CMD,$(PNR_BUILD),$(PNR_UNIT))

pnr-route-checks:
	$(call PNR_CHECKS_CMD,$(PNR_BUILD),$(PNR_UNIT))

clean:
	rm -rf $(BUILD)
