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

.DEFAULT_GOAL := all

.PHONY: all lint lint-verilator lint-slang test coverage elab mutants synth synth-units clean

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

coverage:
	@COVERAGE_DIR=$(BUILD)/coverage dv/run_coverage.sh

elab:
	@mkdir -p $(BUILD)/elab
	@for b in $(BUILDS); do \
	  echo "elaboration check: vgd_$$b"; \
	  $(ELAB_CMD) -F $(RTL)/vgd_$$b.f > $(BUILD)/elab/vgd_$$b.log 2>&1 || { cat $(BUILD)/elab/vgd_$$b.log; exit 1; }; \
	  tail -n 3 $(BUILD)/elab/vgd_$$b.log; \
	done

mutants:
	@dv/mutants/run.sh --wall 900 --units "regs ring split atc ats sub inb cpl port rcv pwr wrp"

.PHONY: formal

formal:
	@BUILD_DIR=$(BUILD)/formal dv/formal/run.sh

synth:
	$(SYNTH_CMD_RO)
	$(SYNTH_CMD_RW)

synth-units:
	$(SYNTH_CMD_UNITS)

clean:
	rm -rf $(BUILD)
