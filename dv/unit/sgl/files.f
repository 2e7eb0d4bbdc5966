-F ../../macros/macros.f
../../../rtl/pkg/vgd_pkg.sv
../../../rtl/if/vgd_stream_if.sv
../../../rtl/if/vgd_cfg_if.sv
../../../rtl/if/vgd_xlate_if.sv
../../../rtl/if/vgd_axi_rd_if.sv
../../../rtl/if/vgd_sgl_if.sv
../../../rtl/lib/vgd_reset_reg.sv
../../../rtl/lib/vgd_rr_arbiter.sv
../../../rtl/lib/vgd_ram_1r1w.sv
-F ../../../rtl/sgl/sgl.f
../../../rtl/sgl/vgd_sgl_checker.sv
../../../rtl/sgl/vgd_sgl_bind.sv
tb_sgl_top.sv
