vgd_sgl_pkg.sv
vgd_sgl_pick.sv
vgd_sgl_scan.sv
vgd_sgl_decode.sv
vgd_sgl_read.sv
vgd_sgl.sv
