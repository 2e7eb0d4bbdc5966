vgd_wrp_pkg.sv
vgd_wrp_rob.sv
vgd_wrp_decode.sv
vgd_wrp_xlate.sv
vgd_wrp_issue.sv
vgd_wrp.sv
