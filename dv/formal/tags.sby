[tasks]
tag_ownership

[options]
timeout 280
mode prove
depth 1

[engines]
smtbmc --nomem yices

[script]
exec -expect-return 0 -- python3 shrink_package.py vgd_pkg.sv NUM_TAGS=8 TAG_W=3 CONTROL_TAG_FIRST=6 GEN_W=2
read_slang -D FORMAL -D TAG_INVARIANTS -D PROP_TAG_OWNERSHIP vgd_pkg.sv vgd_ram_1r1w.sv vgd_split_fifo.sv vgd_split_tags.sv vgd_formal_tags.sv --top vgd_formal_tags
prep -top vgd_formal_tags

[files]
shrink_package.py
../../rtl/pkg/vgd_pkg.sv
../../rtl/lib/vgd_ram_1r1w.sv
../../rtl/split/vgd_split_fifo.sv
../../rtl/split/vgd_split_tags.sv
vgd_formal_tags.sv
