[tasks]
count_fence

[options]
timeout 280
mode prove
depth 1

[engines]
smtbmc --nomem yices

[script]
exec -expect-return 0 -- python3 shrink_package.py vgd_pkg.sv NUM_TAGS=32 TAG_W=5 CONTROL_TAG_FIRST=24 GEN_W=2 OUTSTANDING_W=3
read_slang -D FORMAL -D COUNT_INVARIANTS -D PROP_COUNT_FENCE vgd_pkg.sv vgd_ram_1r1w.sv vgd_inb_count.sv vgd_formal_count.sv --top vgd_formal_count
prep -top vgd_formal_count

[files]
shrink_package.py
../../rtl/pkg/vgd_pkg.sv
../../rtl/lib/vgd_ram_1r1w.sv
../../rtl/inb/vgd_inb_count.sv
vgd_formal_count.sv
