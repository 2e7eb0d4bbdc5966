bind vgd_top vgd_top_checker #(.WRITE_PATH(WRITE_PATH), .QCHANNEL_IDLE(1'b0)) u_top_checker (.*);
