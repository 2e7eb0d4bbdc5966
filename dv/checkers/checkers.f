dv/checkers/vgd_handshake_checker.sv
dv/checkers/vgd_axi_master_checker.sv
dv/checkers/vgd_axi_slave_checker.sv
dv/checkers/vgd_top_checker.sv
dv/checkers/vgd_top_bind.sv
dv/checkers/vgd_top_power_monitor.sv
dv/checkers/vgd_top_power_bind.sv
