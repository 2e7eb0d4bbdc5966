-F ../../macros/macros.f
../../../rtl/pkg/vgd_pkg.sv
../../../rtl/if/vgd_stream_if.sv
../../../rtl/if/vgd_cfg_if.sv
../../../rtl/if/vgd_ring_ctrl_if.sv
../../../rtl/if/vgd_stats_if.sv
../../../rtl/if/vgd_contain_if.sv
../../../rtl/lib/vgd_reset_reg.sv
-F ../../../rtl/regs/regs.f
../../../rtl/regs/vgd_regs_checker.sv
../../../rtl/regs/vgd_regs_bind.sv
tb_regs_top.sv
