-F ../../macros/macros.f
../../../rtl/pkg/vgd_pkg.sv
../../../rtl/if/vgd_stream_if.sv
../../../rtl/if/vgd_cfg_if.sv
../../../rtl/if/vgd_xlate_if.sv
../../../rtl/if/vgd_utlb_if.sv
../../../rtl/if/vgd_inv_if.sv
../../../rtl/if/vgd_read_xlate_if.sv
../../../rtl/lib/vgd_fifo.sv
../../../rtl/lib/vgd_ram_1p.sv
../../../rtl/lib/vgd_ram_1r1w.sv
../../../rtl/lib/vgd_reset_reg.sv
-F ../../../rtl/atc/atc.f
../../../rtl/atc/vgd_atc_checker.sv
../../../rtl/atc/vgd_atc_bind.sv
tb_atc_top.sv
