-F ../../macros/macros.f
../../../rtl/pkg/vgd_pkg.sv
../../../rtl/if/vgd_stream_if.sv
../../../rtl/if/vgd_cfg_if.sv
../../../rtl/if/vgd_xlate_if.sv
../../../rtl/if/vgd_tag_if.sv
../../../rtl/if/vgd_contain_if.sv
../../../rtl/if/vgd_sgl_if.sv
../../../rtl/lib/vgd_fifo.sv
../../../rtl/lib/vgd_skid.sv
../../../rtl/lib/vgd_ram_1r1w.sv
../../../rtl/lib/vgd_reset_reg.sv
-F ../../../rtl/split/split.f
../../../rtl/split/vgd_split_checker.sv
../../../rtl/split/vgd_split_bind.sv
tb_split_top.sv
