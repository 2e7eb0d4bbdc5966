vgd_split_fifo.sv
vgd_split_tags.sv
vgd_split_table.sv
vgd_split.sv
