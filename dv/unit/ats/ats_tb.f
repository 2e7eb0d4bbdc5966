../../../rtl/pkg/vgd_pkg.sv
../../../rtl/if/vgd_stream_if.sv
../../../rtl/if/vgd_cfg_if.sv
../../../rtl/if/vgd_inv_if.sv
../../../rtl/if/vgd_stats_if.sv
../../../rtl/lib/vgd_fifo.sv
../../../rtl/lib/vgd_rr_arbiter.sv
../../../rtl/lib/vgd_reset_reg.sv
-F ../../../rtl/ats/ats.f
../../../rtl/ats/vgd_ats_checker.sv
../../../rtl/ats/vgd_ats_bind.sv
tb_ats_top.sv
