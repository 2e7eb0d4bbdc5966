vgd_rcv_age.sv
vgd_rcv_abort.sv
vgd_rcv.sv
