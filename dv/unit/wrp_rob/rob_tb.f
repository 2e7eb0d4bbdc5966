../../../rtl/pkg/vgd_pkg.sv
../../../rtl/if/vgd_stream_if.sv
../../../rtl/lib/vgd_fifo.sv
../../../rtl/lib/vgd_skid.sv
../../../rtl/lib/vgd_rr_arbiter.sv
../../../rtl/lib/vgd_ram_1p.sv
../../../rtl/lib/vgd_ram_1r1w.sv
-F ../../macros/macros.f
