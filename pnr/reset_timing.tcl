# The placement repairs have buffered the reset net, so from the clock tree on its paths are
# timed as data. Lifting the false path is enough, because the constraints give rst_n the same
# port delays and clock as every other input.
unset_path_exceptions -from [get_ports rst_n]

# a port delay lost on the way would leave the reset untimed, which is no pass
if {[llength [find_timing_paths -from [get_ports rst_n] -path_delay max]] == 0} {
  error "no timed path from rst_n after lifting its false path"
}
