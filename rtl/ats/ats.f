vgd_ats_inv.sv
vgd_ats_prq.sv
vgd_ats.sv
