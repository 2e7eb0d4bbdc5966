# read_mark_ready follows abort_mark_valid through one gate, so the two pins are kept side by side
set_io_pin_constraint -group -order -pin_names {abort_mark_valid read_mark_ready}
