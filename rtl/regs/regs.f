vgd_regs_pkg.sv
vgd_regs_mailbox.sv
vgd_regs.sv
