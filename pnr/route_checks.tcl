# the same figures after detailed routing, with parasitics from the global route, for a layout
# whose shorts stop the extraction of the final report
set ::checks_stage 5
estimate_parasitics -global_routing
source [file join [file dirname [info script]] final_checks.tcl]
unset ::checks_stage
