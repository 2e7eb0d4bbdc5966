[tasks]
rob_order order
rob_fill fill
rob_progress progress

[options]
timeout 280
order: mode prove
order: depth 1
fill: mode prove
fill: depth 1
progress: mode prove
progress: depth 1

[engines]
order: smtbmc --nomem yices
fill: smtbmc --nomem yices
progress: smtbmc --nomem yices

[script]
order: read_slang -D FORMAL -D ROB_INVARIANTS -D PROP_ROB_ORDER --blackboxed-module fakeregfile_64x64 vgd_pkg.sv fakeregfile_64x64.sv vgd_ram_1r1w.sv vgd_fifo.sv vgd_wrp_rob.sv vgd_formal_rob.sv --top vgd_formal_rob
fill: read_slang -D FORMAL -D ROB_INVARIANTS -D PROP_ROB_FILL --blackboxed-module fakeregfile_64x64 vgd_pkg.sv fakeregfile_64x64.sv vgd_ram_1r1w.sv vgd_fifo.sv vgd_wrp_rob.sv vgd_formal_rob.sv --top vgd_formal_rob
progress: read_slang -D FORMAL -D ROB_INVARIANTS -D PROP_ROB_PROGRESS --blackboxed-module fakeregfile_64x64 vgd_pkg.sv fakeregfile_64x64.sv vgd_ram_1r1w.sv vgd_fifo.sv vgd_wrp_rob.sv vgd_formal_rob.sv --top vgd_formal_rob
cutpoint -blackbox
# beat data comes from the cut banks and is not checked, so it is left out of the proof
delete -output vgd_formal_rob/w:beat
prep -top vgd_formal_rob

[files]
../../rtl/pkg/vgd_pkg.sv
../../dv/macros/fakeregfile_64x64.sv
../../rtl/lib/vgd_ram_1r1w.sv
../../rtl/lib/vgd_fifo.sv
../../rtl/wrp/vgd_wrp_rob.sv
vgd_formal_rob.sv
