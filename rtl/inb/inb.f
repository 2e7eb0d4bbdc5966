vgd_inb_pkg.sv
vgd_inb_decode.sv
vgd_inb_count.sv
vgd_inb_issue.sv
vgd_inb_write.sv
vgd_inb_read.sv
vgd_inb.sv
