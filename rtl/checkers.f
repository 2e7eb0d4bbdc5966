split/vgd_split_checker.sv
split/vgd_split_bind.sv
sub/vgd_sub_checker.sv
sub/vgd_sub_bind.sv
regs/vgd_regs_checker.sv
regs/vgd_regs_bind.sv
ring/vgd_ring_checker.sv
ring/vgd_ring_bind.sv
atc/vgd_atc_checker.sv
atc/vgd_atc_bind.sv
cpl/vgd_cpl_checker.sv
cpl/vgd_cpl_bind.sv
port/vgd_port_checker.sv
port/vgd_port_reset_checker.sv
port/vgd_port_bind.sv
inb/vgd_inb_checker.sv
inb/vgd_inb_bind.sv
ats/vgd_ats_checker.sv
ats/vgd_ats_bind.sv
rcv/vgd_rcv_checker.sv
rcv/vgd_rcv_bind.sv
pwr/vgd_pwr_checker.sv
pwr/vgd_pwr_bind.sv
sgl/vgd_sgl_checker.sv
sgl/vgd_sgl_bind.sv
