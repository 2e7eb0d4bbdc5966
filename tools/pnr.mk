# unit layout: synthesis of each unit with gatesyn, then the OpenROAD flow scripts on laypnr

# PNR_CPUS pins the layout jobs to a CPU list (taskset -c) and is empty by
# default, because a fixed list fails on a machine with fewer CPUs
PNR_CORES ?= 3
PNR_CPUS ?=
pnr_pin = $(if $(strip $(PNR_CPUS)),taskset -c $(PNR_CPUS))

# units from small to large; a unit without WRITE_PATH is the same in both builds
PNR_UNITS_RO ?= vgd_pwr vgd_up_port vgd_mem_port vgd_sub vgd_split vgd_sgl vgd_rcv vgd_ring vgd_ats vgd_regs vgd_cpl vgd_atc vgd_inb
PNR_UNITS_RW ?= vgd_pwr vgd_up_port vgd_mem_port vgd_wrp vgd_split vgd_ring vgd_regs vgd_atc vgd_inb
PNR_WRITE_PATH_UNITS := vgd_regs vgd_ring vgd_split vgd_atc vgd_inb vgd_mem_port vgd_up_port vgd_pwr

pnr_parameters = $(strip $(if $(filter $(2),$(PNR_WRITE_PATH_UNITS)),WRITE_PATH=$(if $(filter vgd_rw,$(1)),1,0)) $(PNR_PARAMETERS_$(2)))

# $(1): build, $(2): unit
PNR_UNIT_CMD = NUM_CORES=$(PNR_CORES) FLOW_HOME=$(FLOW_HOME) $(pnr_pin) \
  $(ROOT)/tools/pnr_unit.sh $(1) $(2) "$(call pnr_parameters,$(1),$(2))" $(PNR_STOP)

# equivalence of a routed unit netlist with its RTL; only exit 0 passes
PNR_EQ_CMD = NUM_CORES=$(PNR_CORES) FLOW_HOME=$(FLOW_HOME) $(pnr_pin) \
  $(ROOT)/tools/eqcheck_unit.sh $(1) $(2)

# route checks of a unit that was routed before the route hook was set
PNR_CHECKS_CMD = NUM_CORES=$(PNR_CORES) FLOW_HOME=$(FLOW_HOME) $(pnr_pin) \
  $(ROOT)/tools/pnr_checks.sh $(1) $(2)
