../../rtl/pkg/vgd_pkg.sv
../../rtl/inb/vgd_inb_pkg.sv
../../dv/macros/fakeregfile_64x64.sv
../../dv/macros/fakeregfile_128x64.sv
../../dv/macros/fakeregfile_32x46.sv
../../dv/macros/fakeram7_256x256.sv
../../dv/macros/fakeram7_64x256.sv
../../dv/macros/fakeram_256x128.sv
../../dv/macros/fakeram_256x64.sv
../../dv/macros/fakeram7_256x32.sv
../../dv/macros/fakeram7_2048x39.sv
../../dv/macros/fakeram7_128x64.sv
../../rtl/lib/vgd_ram_1r1w.sv
../../rtl/lib/vgd_ram_1p.sv
../../rtl/lib/vgd_fifo.sv
../../rtl/lib/vgd_rr_arbiter.sv
../../rtl/atc/vgd_atc_epoch.sv
../../rtl/wrp/vgd_wrp_rob.sv
../../rtl/if/vgd_stream_if.sv
../../rtl/if/vgd_tag_if.sv
../../rtl/ring/vgd_ring_rid_pool.sv
../../rtl/split/vgd_split_fifo.sv
../../rtl/split/vgd_split_tags.sv
../../rtl/split/vgd_split_out.sv
../../rtl/inb/vgd_inb_slot_fifo.sv
../../rtl/ats/vgd_ats_prq.sv
../../rtl/inb/vgd_inb_count.sv
../../rtl/if/vgd_cfg_if.sv
../../rtl/if/vgd_contain_if.sv
../../rtl/if/vgd_stats_if.sv
../../rtl/lib/vgd_reset_reg.sv
../../rtl/rcv/vgd_rcv_age.sv
../../rtl/rcv/vgd_rcv_abort.sv
../../rtl/rcv/vgd_rcv.sv
../../rtl/inb/vgd_inb_pick.sv
../../rtl/inb/vgd_inb_wheel.sv
../../rtl/inb/vgd_inb_stage.sv
../../rtl/if/vgd_sgl_if.sv
../../rtl/if/vgd_xlate_if.sv
../../rtl/if/vgd_axi_rd_if.sv
../../rtl/sgl/vgd_sgl_pkg.sv
../../rtl/sgl/vgd_sgl_pick.sv
../../rtl/sgl/vgd_sgl_scan.sv
../../rtl/sgl/vgd_sgl_decode.sv
../../rtl/sgl/vgd_sgl_read.sv
../../rtl/sgl/vgd_sgl.sv
vgd_formal_fifo.sv
vgd_formal_arbiter.sv
vgd_formal_epoch.sv
vgd_formal_rob.sv
vgd_formal_rid.sv
vgd_formal_tags.sv
vgd_formal_cut.sv
vgd_formal_slots.sv
vgd_formal_prq.sv
vgd_formal_count.sv
vgd_formal_rcv.sv
vgd_formal_stage.sv
vgd_formal_sgl.sv
vgd_formal_fifo_checker.sv
vgd_formal_arbiter_checker.sv
vgd_formal_epoch_checker.sv
vgd_formal_rob_checker.sv
vgd_formal_rid_checker.sv
vgd_formal_tags_checker.sv
vgd_formal_cut_checker.sv
vgd_formal_slots_checker.sv
vgd_formal_prq_checker.sv
vgd_formal_count_checker.sv
vgd_formal_rcv_checker.sv
vgd_formal_stage_checker.sv
vgd_formal_sgl_checker.sv
vgd_formal_bind.sv
vgd_formal_tb.sv
