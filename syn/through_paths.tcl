# paths from a unit's inputs to its outputs that pass no register, at the slow corner:
# one line per input, output and bit with the largest delay, for syn/port_budgets.py
# run: NETLIST=... TOP=... OUTPUT=... sta -no_splash -exit syn/through_paths.tcl
set library_folder $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
foreach library [concat \
    [glob $library_folder/asap7sc7p5t_{AO,INVBUF,OA,SIMPLE}_RVT_SS_nldm_2*.lib.gz] \
    [list $library_folder/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib] \
    [glob $library_folder/fakeram*.lib $library_folder/fakeregfile*.lib]] {
  read_liberty $library
}
read_verilog $::env(NETLIST)
link_design $::env(TOP)

# both ends on one virtual clock at zero delay, so that the slack gives the delay
set period 3000
create_clock -name clk -period $period [get_ports clk]
create_clock -name through -period $period
set inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay 0 -clock through $inputs
set_output_delay 0 -clock through [all_outputs]

set worst [dict create]
foreach path [find_timing_paths -from $inputs -to [all_outputs] -path_delay max \
    -group_path_count 100000 -endpoint_path_count 4000 -unique_paths_to_endpoint] {
  set key "[get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]"
  set delay [expr {$period - [get_property $path slack]}]
  if {![dict exists $worst $key] || [dict get $worst $key] < $delay} {
    dict set worst $key $delay
  }
}
set channel [open $::env(OUTPUT) w]
foreach key [lsort [dict keys $worst]] {
  puts $channel "$key [format %.0f [dict get $worst $key]]"
}
close $channel
