../../rtl/pkg/vgd_pkg.sv
../../dv/macros/fakeregfile_64x64.sv
../../rtl/lib/vgd_ram_1r1w.sv
../../rtl/lib/vgd_fifo.sv
../../rtl/lib/vgd_rr_arbiter.sv
../../rtl/atc/vgd_atc_epoch.sv
../../rtl/wrp/vgd_wrp_rob.sv
vgd_formal_fifo.sv
vgd_formal_arbiter.sv
vgd_formal_epoch.sv
vgd_formal_rob.sv
vgd_formal_fifo_checker.sv
vgd_formal_arbiter_checker.sv
vgd_formal_epoch_checker.sv
vgd_formal_rob_checker.sv
vgd_formal_bind.sv
vgd_formal_tb.sv
