vgd_sub_reader.sv
vgd_sub_doorbell.sv
vgd_sub.sv
