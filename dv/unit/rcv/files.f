-F ../../macros/macros.f
../../../rtl/pkg/vgd_pkg.sv
../../../rtl/if/vgd_stream_if.sv
../../../rtl/if/vgd_cfg_if.sv
../../../rtl/if/vgd_stats_if.sv
../../../rtl/if/vgd_contain_if.sv
../../../rtl/lib/vgd_fifo.sv
../../../rtl/lib/vgd_ram_1r1w.sv
../../../rtl/lib/vgd_reset_reg.sv
-F ../../../rtl/rcv/rcv.f
../../../rtl/rcv/vgd_rcv_checker.sv
../../../rtl/rcv/vgd_rcv_bind.sv
tb_rcv_top.sv
