[tasks]
rid_ownership

[options]
timeout 280
mode prove
depth 1

[engines]
smtbmc --nomem yices

[script]
exec -expect-return 0 -- python3 shrink_package.py vgd_pkg.sv NUM_RIDS=8 RID_W=3
read_slang -D FORMAL -D RID_INVARIANTS -D PROP_RID_OWNERSHIP vgd_pkg.sv vgd_ram_1r1w.sv vgd_fifo.sv vgd_ring_rid_pool.sv vgd_formal_rid.sv --top vgd_formal_rid
prep -top vgd_formal_rid

[files]
shrink_package.py
../../rtl/pkg/vgd_pkg.sv
../../rtl/lib/vgd_ram_1r1w.sv
../../rtl/lib/vgd_fifo.sv
../../rtl/ring/vgd_ring_rid_pool.sv
vgd_formal_rid.sv
