# the reset net has been buffered by the placement repairs, so from the clock tree on it is
# timed as a data input, with the port delays that the constraints give the other inputs
# the flow clears SDC_FILE before this stage
set sdc_file [file normalize [file join [file dirname [info script]] .. syn vgd.sdc]]
set sdc_channel [open $sdc_file]
set sdc_text [read $sdc_channel]
close $sdc_channel
if {![regexp -line {^set input_max\s+(\S+)} $sdc_text -> reset_max]
    || ![regexp -line {^set input_min\s+(\S+)} $sdc_text -> reset_min]} {
  error "no input_max or input_min in $sdc_file"
}

unset_path_exceptions -from [get_ports rst_n]
set_input_delay -max $reset_max -clock clk [get_ports rst_n]
set_input_delay -min $reset_min -clock clk [get_ports rst_n]
