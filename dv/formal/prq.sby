[tasks]
prq_bound

[options]
timeout 280
mode prove
depth 8

[engines]
smtbmc --nomem yices

[script]
exec -expect-return 0 -- python3 shrink_package.py vgd_pkg.sv PRG_SLOTS=4 PRG_W=4
read_slang -D FORMAL -D PRQ_INVARIANTS -D PROP_PRQ_BOUND vgd_pkg.sv vgd_stream_if.sv vgd_fifo.sv vgd_rr_arbiter.sv vgd_ats_prq.sv vgd_formal_prq.sv --top vgd_formal_prq
prep -top vgd_formal_prq

[files]
shrink_package.py
../../rtl/pkg/vgd_pkg.sv
../../rtl/if/vgd_stream_if.sv
../../rtl/lib/vgd_fifo.sv
../../rtl/lib/vgd_rr_arbiter.sv
../../rtl/ats/vgd_ats_prq.sv
vgd_formal_prq.sv
