// entries of rtl/common.f in order, without the macro simulation models
// (the PDK's Liberty and LEF views stand for the macros) and with the
// clock gate wrapper taken from its ASAP7 mapping
../rtl/pkg/vgd_pkg.sv
../rtl/if/vgd_stream_if.sv
../rtl/if/vgd_tag_if.sv
../rtl/if/vgd_cfg_if.sv
../rtl/if/vgd_ring_ctrl_if.sv
../rtl/if/vgd_xlate_if.sv
../rtl/if/vgd_utlb_if.sv
../rtl/if/vgd_inv_if.sv
../rtl/if/vgd_axi_wr_if.sv
../rtl/if/vgd_axi_rd_if.sv
../rtl/if/vgd_stats_if.sv
../rtl/if/vgd_contain_if.sv
../rtl/if/vgd_read_xlate_if.sv
../rtl/if/vgd_sgl_if.sv
vgd_clock_gate_asap7.sv
../rtl/lib/vgd_reset_reg.sv
../rtl/lib/vgd_fifo.sv
../rtl/lib/vgd_skid.sv
../rtl/lib/vgd_rr_arbiter.sv
../rtl/lib/vgd_ram_1p.sv
../rtl/lib/vgd_ram_1r1w.sv
-F ../rtl/regs/regs.f
-F ../rtl/rcv/rcv.f
-F ../rtl/ring/ring.f
-F ../rtl/split/split.f
-F ../rtl/sgl/sgl.f
-F ../rtl/atc/atc.f
-F ../rtl/ats/ats.f
-F ../rtl/sub/sub.f
-F ../rtl/inb/inb.f
-F ../rtl/cpl/cpl.f
-F ../rtl/port/port.f
-F ../rtl/pwr/pwr.f
../rtl/top/vgd_top.sv
