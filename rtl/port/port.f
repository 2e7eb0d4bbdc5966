vgd_port_write.sv
vgd_mem_port.sv
vgd_up_port.sv
