# units: picoseconds
set clock_period 3000
set input_max 900
set input_min 50
set output_max 900
set output_min 50

create_clock -name clk -period $clock_period [get_ports clk]

# the layout flow names its top in DESIGN_NAME; synthesis answers current_design with an object
if {[info exists ::env(DESIGN_NAME)]} {
  set design_name $::env(DESIGN_NAME)
} else {
  set design_name [get_name [current_design]]
}

# A unit laid out alone (top vgd_*_unit) has ports that, in the block, are driven and captured
# by registers on the same clock tree, so the port delays count from virtual clocks that arrive
# with the tree's insertion delay. Source latencies are used because they survive the clock tree.
set input_clock clk
set output_clock clk
if {[string match *_unit $design_name]} {
  # clock arrival at the registers after the clock trees of vgd_rcv and vgd_ring
  # (CTS reports and the registers' clock pins): 391 to 452 ps at WC, 203 to 260 ps at BC
  set tree_insertion_wc 440
  set tree_insertion_bc 210

  # One latency cannot follow the tree across the corners. Inputs take the WC figure, at which
  # their setup and hold bind. Outputs take the BC figure: with the WC one their hold at BC is
  # checked 230 ps late, and with this one their setup at WC is 230 ps pessimistic.
  create_clock -name clk_in -period $clock_period
  set_clock_latency -source $tree_insertion_wc [get_clocks clk_in]
  create_clock -name clk_out -period $clock_period
  set_clock_latency -source $tree_insertion_bc [get_clocks clk_out]

  # the ideal clock carries the WC figure until the tree is built, so that ports and registers agree
  set_clock_latency $tree_insertion_wc [get_clocks clk]
  set input_clock clk_in
  set output_clock clk_out
}

# every input but the clock, the reset included
set timed_inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -max $input_max -clock $input_clock $timed_inputs
set_input_delay -min $input_min -clock $input_clock $timed_inputs
set_output_delay -max $output_max -clock $output_clock [all_outputs]
set_output_delay -min $output_min -clock $output_clock [all_outputs]

# The reset port drives only the first reset register and is unbuffered until placement, so
# its path is cut here. The layout flow lifts the exception from the clock tree on and times it
# with the delays above.
set_false_path -from [get_ports rst_n]
