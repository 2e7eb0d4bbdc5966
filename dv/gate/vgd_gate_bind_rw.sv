// a netlist has no parameters, so the build is given by value
bind vgd_top vgd_top_checker #(.WRITE_PATH(1'b1), .QCHANNEL_IDLE(1'b0)) u_top_checker (.*);
