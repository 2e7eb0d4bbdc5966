# one configuration for every unit: the caller names the unit, its wrapper, its build and its netlist
export PLATFORM = asap7
export DESIGN_NAME = $(PNR_TOP)
export DESIGN_NICKNAME = $(PNR_BUILD)_$(PNR_UNIT)
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE = $(PNR_ROOT)/syn/vgd.sdc

# macros
PNR_MACROS = fakeram_256x128 fakeram7_256x256 fakeregfile_64x64 fakeregfile_128x64
PNR_REGISTER_FILES = fakeregfile_64x64 fakeregfile_128x64
PNR_MACRO_VIEWS = $(WORK_HOME)/macro_views
export ADDITIONAL_LEFS = $(foreach macro,$(filter-out $(PNR_REGISTER_FILES),$(PNR_MACROS)),$(PLATFORM_DIR)/lef/$(macro).lef) \
  $(foreach macro,$(PNR_REGISTER_FILES),$(PNR_MACRO_VIEWS)/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# register-file views with M4 obstructed up to their edges, written into the build folder
$(PNR_MACRO_VIEWS)/%.lef: $(PNR_ROOT)/pnr/macro_views.py
	python3 $< $(PLATFORM_DIR)/lef/$*.lef $@

# corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# floorplan: the stream ports of a unit need pins on two layers each way
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
# a unit with many ports and few cells gets a larger die, so that its pins fit on the edge
# (the pin placer takes every second track, about 18 pins per um of perimeter)
UTILIZATION_vgd_up_port = 10
UTILIZATION_vgd_mem_port = 12
UTILIZATION_vgd_regs = 20
UTILIZATION_vgd_ring = 30
# the inbound router's generation RAMs crowd the die's edge at 40%, where global routing overflowed
UTILIZATION_vgd_inb = 32
export CORE_UTILIZATION = $(or $(UTILIZATION_$(PNR_UNIT)),40)
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60

# Detailed routing moves clock arrival after the last hold repair, by up to 34 ps in vgd_sub, and
# left ports of these units short of hold at BC, so their repairs keep a margin.
HOLD_MARGIN_vgd_sub = 30
HOLD_MARGIN_vgd_split = 30
HOLD_MARGIN_vgd_regs = 30
HOLD_MARGIN_vgd_cpl = 20
HOLD_MARGIN_vgd_wrp = 20
HOLD_MARGIN_vgd_inb = 20
HOLD_MARGIN_vgd_ring = 20
HOLD_MARGIN_vgd_mem_port = 20
export HOLD_SLACK_MARGIN = $(or $(HOLD_MARGIN_$(PNR_UNIT)),0)

# hooks
export POST_DETAIL_ROUTE_TCL = $(PNR_ROOT)/pnr/route_checks.tcl
export POST_FINAL_REPORT_TCL = $(PNR_ROOT)/pnr/final_checks.tcl
export PRE_CTS_TCL = $(PNR_ROOT)/pnr/reset_timing.tcl
export POST_CTS_TCL = $(PNR_ROOT)/pnr/hold_repair.tcl
