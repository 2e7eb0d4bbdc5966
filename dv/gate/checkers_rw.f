rtl/pkg/vgd_pkg.sv
dv/checkers/vgd_handshake_checker.sv
dv/checkers/vgd_axi_master_checker.sv
dv/checkers/vgd_axi_slave_checker.sv
dv/checkers/vgd_top_checker.sv
dv/gate/vgd_gate_bind_rw.sv
