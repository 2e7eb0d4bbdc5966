-F ../../macros/macros.f
../../../rtl/pkg/vgd_pkg.sv
../../../rtl/if/vgd_stream_if.sv
../../../rtl/if/vgd_cfg_if.sv
../../../rtl/if/vgd_axi_wr_if.sv
../../../rtl/lib/vgd_fifo.sv
../../../rtl/lib/vgd_ram_1r1w.sv
../../../rtl/lib/vgd_reset_reg.sv
-F ../../../rtl/sub/sub.f
../../../rtl/sub/vgd_sub_checker.sv
../../../rtl/sub/vgd_sub_bind.sv
tb_sub_top.sv
