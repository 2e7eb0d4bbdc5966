-F ../dv/macros/macros.f
pkg/vgd_pkg.sv
if/vgd_stream_if.sv
if/vgd_tag_if.sv
if/vgd_cfg_if.sv
if/vgd_ring_ctrl_if.sv
if/vgd_xlate_if.sv
if/vgd_utlb_if.sv
if/vgd_inv_if.sv
if/vgd_axi_wr_if.sv
if/vgd_axi_rd_if.sv
if/vgd_stats_if.sv
if/vgd_contain_if.sv
if/vgd_read_xlate_if.sv
if/vgd_sgl_if.sv
lib/vgd_clock_gate.sv
lib/vgd_reset_reg.sv
lib/vgd_fifo.sv
lib/vgd_skid.sv
lib/vgd_rr_arbiter.sv
lib/vgd_ram_1p.sv
lib/vgd_ram_1r1w.sv
-F regs/regs.f
-F rcv/rcv.f
-F ring/ring.f
-F split/split.f
-F sgl/sgl.f
-F atc/atc.f
-F ats/ats.f
-F sub/sub.f
-F inb/inb.f
-F cpl/cpl.f
-F port/port.f
-F pwr/pwr.f
top/vgd_top.sv
