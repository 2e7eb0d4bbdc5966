-F ../../macros/macros.f
../../../rtl/pkg/vgd_pkg.sv
../../../rtl/if/vgd_stream_if.sv
../../../rtl/if/vgd_tag_if.sv
../../../rtl/if/vgd_cfg_if.sv
../../../rtl/if/vgd_utlb_if.sv
../../../rtl/if/vgd_axi_wr_if.sv
../../../rtl/if/vgd_stats_if.sv
../../../rtl/if/vgd_contain_if.sv
../../../rtl/lib/vgd_reset_reg.sv
../../../rtl/lib/vgd_fifo.sv
../../../rtl/lib/vgd_skid.sv
../../../rtl/lib/vgd_ram_1r1w.sv
../../../rtl/lib/vgd_ram_1p.sv
../../../rtl/inb/vgd_inb_pkg.sv
../../../rtl/inb/vgd_inb_pick.sv
../../../rtl/inb/vgd_inb_slot_fifo.sv
../../../rtl/inb/vgd_inb_decode.sv
../../../rtl/inb/vgd_inb_count.sv
../../../rtl/inb/vgd_inb_issue.sv
../../../rtl/inb/vgd_inb_write.sv
../../../rtl/inb/vgd_inb_wheel.sv
../../../rtl/inb/vgd_inb_stage.sv
../../../rtl/inb/vgd_inb_read.sv
../../../rtl/inb/vgd_inb.sv
../../../rtl/inb/vgd_inb_checker.sv
../../../rtl/inb/vgd_inb_bind.sv
tb_inb_top.sv
