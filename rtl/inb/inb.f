vgd_inb_pkg.sv
vgd_inb_pick.sv
vgd_inb_slot_fifo.sv
vgd_inb_decode.sv
vgd_inb_count.sv
vgd_inb_issue.sv
vgd_inb_write.sv
vgd_inb_wheel.sv
vgd_inb_stage.sv
vgd_inb_read.sv
vgd_inb.sv
