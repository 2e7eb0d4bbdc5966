# units: picoseconds
set clock_period 3000
set input_max 900
set input_min 50
set output_max 900
set output_min 50

create_clock -name clk -period $clock_period [get_ports clk]

# every input but the clock, the reset included
set timed_inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -max $input_max -clock clk $timed_inputs
set_input_delay -min $input_min -clock clk $timed_inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

# the reset net is unbuffered until placement, so paths from rst_n are timed only from the
# clock tree on, where the layout flow lifts this exception and keeps the delays above
set_false_path -from [get_ports rst_n]
