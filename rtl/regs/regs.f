vgd_regs.sv
