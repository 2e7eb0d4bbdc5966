# synthesis with gatesyn on ASAP7, slow corner, RVT

GATESYN ?= gatesyn
FLOW_HOME ?= /opt/orfs/flow
SYNTH_PLATFORM ?= $(FLOW_HOME)/platforms/asap7
SYNTH_THREADS ?= $(shell nproc)

SYNTH_DIR := $(BUILD)/synth
SYNTH_LIST := $(ROOT)/syn/vgd_ro_syn.f
SYNTH_SDC := $(ROOT)/syn/vgd.sdc
SYNTH_SCRIPT := $(ROOT)/tools/synth.tcl

# libraries
SYNTH_LIB_DIR := $(SYNTH_PLATFORM)/lib/NLDM
export SYNTH_LIBS := \
  $(SYNTH_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(SYNTH_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(SYNTH_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(SYNTH_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(SYNTH_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
export SYNTH_MACRO_LIBS := \
  $(sort $(wildcard $(SYNTH_LIB_DIR)/fakeram*.lib $(SYNTH_LIB_DIR)/fakeregfile*.lib))
export SYNTH_LEFS := \
  $(SYNTH_PLATFORM)/lef/asap7_tech_1x_201209.lef \
  $(SYNTH_PLATFORM)/lef/asap7sc7p5t_28_R_1x_220121a.lef \
  $(sort $(wildcard $(SYNTH_PLATFORM)/lef/fakeram*.lef $(SYNTH_PLATFORM)/lef/fakeregfile*.lef))

# the platform's dont-use list
export SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
export SYNTH_THREADS

# file list in step with rtl/common.f
SYNTH_LIST_CHECK = diff \
  <(grep -v 'macros/macros.f' $(RTL)/common.f | sed -e 's|^-F |-F ../rtl/|;t' -e 's|^|../rtl/|' \
    | sed 's|^../rtl/lib/vgd_clock_gate.sv$$|vgd_clock_gate_asap7.sv|') \
  <(grep -v '^//' $(SYNTH_LIST))

# $(1): flat or units, $(2): output folder
define synth_run
	@$(SYNTH_LIST_CHECK) || { echo "syn/vgd_ro_syn.f is out of step with rtl/common.f"; exit 1; }
	@rm -rf $(2) && mkdir -p $(2)
	@$(GATESYN) --version > $(2)/version.txt
	@echo "$$(git -C $(ROOT) rev-parse HEAD)$$(git -C $(ROOT) diff --quiet HEAD -- rtl syn || echo ' dirty')" > $(2)/commit.txt
	cd $(2) && $(GATESYN) $(SYNTH_SCRIPT) $(1) vgd_top $(or $(3),$(SYNTH_LIST)) $(SYNTH_SDC) $(2) > $(2)/synth.log 2>&1 \
	  || { tail -n 20 $(2)/synth.log; exit 1; }
	@grep -h 'FLOW-040' $(2)/synth.log
	@cat $(2)/units.txt
endef

SYNTH_CMD_RO = $(call synth_run,flat,$(SYNTH_DIR)/vgd_ro)
SYNTH_CMD_RW = $(call synth_run,flat,$(SYNTH_DIR)/vgd_rw,$(ROOT)/syn/vgd_rw_syn.f)
SYNTH_CMD_UNITS = $(call synth_run,units,$(SYNTH_DIR)/units)
