bind vgd_top vgd_top_checker #(.WRITE_PATH(WRITE_PATH)) u_top_checker (.*);
