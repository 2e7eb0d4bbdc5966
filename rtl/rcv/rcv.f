vgd_rcv_abort.sv
vgd_rcv.sv
