vgd_pwr_hold.sv
vgd_pwr_qchan.sv
vgd_pwr.sv
