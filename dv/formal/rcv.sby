[tasks]
rcv_window

[options]
timeout 280
mode prove
depth 1

[engines]
smtbmc --nomem yices

[script]
exec -expect-return 0 -- python3 shrink_package.py vgd_pkg.sv NUM_TAGS=8 TAG_W=3 CONTROL_TAG_FIRST=6 GEN_W=2 NUM_DRIVES=2 DRIVE_W=1
read_slang -D FORMAL -D RCV_INVARIANTS -D PROP_RCV_WINDOW vgd_pkg.sv vgd_cfg_if.sv vgd_stream_if.sv vgd_contain_if.sv vgd_stats_if.sv vgd_ram_1r1w.sv vgd_fifo.sv vgd_reset_reg.sv vgd_rcv_age.sv vgd_rcv_abort.sv vgd_rcv.sv vgd_formal_rcv.sv --top vgd_formal_rcv
prep -top vgd_formal_rcv

[files]
shrink_package.py
../../rtl/pkg/vgd_pkg.sv
../../rtl/if/vgd_cfg_if.sv
../../rtl/if/vgd_stream_if.sv
../../rtl/if/vgd_contain_if.sv
../../rtl/if/vgd_stats_if.sv
../../rtl/lib/vgd_ram_1r1w.sv
../../rtl/lib/vgd_fifo.sv
../../rtl/lib/vgd_reset_reg.sv
../../rtl/rcv/vgd_rcv_age.sv
../../rtl/rcv/vgd_rcv_abort.sv
../../rtl/rcv/vgd_rcv.sv
vgd_formal_rcv.sv
