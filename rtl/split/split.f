vgd_split_pkg.sv
vgd_split_fifo.sv
vgd_split_tags.sv
vgd_split_table.sv
vgd_split_store.sv
vgd_split_cutter.sv
vgd_split_xlate.sv
vgd_split_lists.sv
vgd_split_pages.sv
vgd_split_out.sv
vgd_split_actions.sv
vgd_split_cancel.sv
vgd_split_walk.sv
vgd_split_events.sv
vgd_split.sv
