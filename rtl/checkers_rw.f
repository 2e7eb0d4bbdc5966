-F checkers.f
wrp/vgd_wrp_rob_checker.sv
wrp/vgd_wrp_rob_bind.sv
wrp/vgd_wrp_checker.sv
wrp/vgd_wrp_bind.sv
