-F ../../macros/macros.f
../../../rtl/pkg/vgd_pkg.sv
../../../rtl/if/vgd_stream_if.sv
../../../rtl/if/vgd_cfg_if.sv
../../../rtl/if/vgd_ring_ctrl_if.sv
../../../rtl/if/vgd_axi_rd_if.sv
../../../rtl/if/vgd_contain_if.sv
../../../rtl/lib/vgd_fifo.sv
../../../rtl/lib/vgd_ram_1r1w.sv
../../../rtl/lib/vgd_reset_reg.sv
-F ../../../rtl/ring/ring.f
../../../rtl/ring/vgd_ring_checker.sv
../../../rtl/ring/vgd_ring_bind.sv
tb_ring_top.sv
