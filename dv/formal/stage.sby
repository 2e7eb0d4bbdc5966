[tasks]
stage_take take
stage_free free
stage_count count
stage_flags flags

[options]
timeout 900
mode prove
depth 1

[engines]
smtbmc --nomem bitwuzla

[script]
exec -expect-return 0 -- python3 shrink_package.py vgd_pkg.sv DATA_W=8 STAGE_BEATS=128 STAGE_TIMEOUT=4
exec -expect-return 0 -- python3 shrink_package.py vgd_inb_pkg.sv STAGE_SLOTS=64 WHEEL_W=3
take: read_slang -D FORMAL -D STAGE_INVARIANTS -D STAGE_PLACE_INVARIANTS -D PROP_STAGE_TAKE vgd_pkg.sv vgd_inb_pkg.sv fakeregfile_64x64.sv fakeregfile_128x64.sv fakeregfile_32x46.sv vgd_ram_1r1w.sv vgd_ram_1p.sv vgd_fifo.sv vgd_inb_pick.sv vgd_inb_slot_fifo.sv vgd_inb_wheel.sv vgd_inb_stage.sv vgd_formal_stage.sv --top vgd_formal_stage
free: read_slang -D FORMAL -D STAGE_INVARIANTS -D STAGE_COUNT_INVARIANTS -D PROP_STAGE_FREE vgd_pkg.sv vgd_inb_pkg.sv fakeregfile_64x64.sv fakeregfile_128x64.sv fakeregfile_32x46.sv vgd_ram_1r1w.sv vgd_ram_1p.sv vgd_fifo.sv vgd_inb_pick.sv vgd_inb_slot_fifo.sv vgd_inb_wheel.sv vgd_inb_stage.sv vgd_formal_stage.sv --top vgd_formal_stage
count: read_slang -D FORMAL -D STAGE_INVARIANTS -D STAGE_PLACE_COUNT_INVARIANTS -D PROP_STAGE_COUNT vgd_pkg.sv vgd_inb_pkg.sv fakeregfile_64x64.sv fakeregfile_128x64.sv fakeregfile_32x46.sv vgd_ram_1r1w.sv vgd_ram_1p.sv vgd_fifo.sv vgd_inb_pick.sv vgd_inb_slot_fifo.sv vgd_inb_wheel.sv vgd_inb_stage.sv vgd_formal_stage.sv --top vgd_formal_stage
flags: read_slang -D FORMAL -D STAGE_INVARIANTS -D STAGE_QUEUE_INVARIANTS -D PROP_STAGE_FLAGS vgd_pkg.sv vgd_inb_pkg.sv fakeregfile_64x64.sv fakeregfile_128x64.sv fakeregfile_32x46.sv vgd_ram_1r1w.sv vgd_ram_1p.sv vgd_fifo.sv vgd_inb_pick.sv vgd_inb_slot_fifo.sv vgd_inb_wheel.sv vgd_inb_stage.sv vgd_formal_stage.sv --top vgd_formal_stage
# slot ownership needs none of the RAM contents, so their read data is left free, and the
# ports are taken off so that only the logic behind the assertions is kept
cutpoint w:u_stage.u_desc.read_data w:u_stage.u_fill.read_data w:u_stage.u_wheel.u_wheel.read_data w:u_stage.g_bank*.u_ram.read_data
# the counts and the queue marks need no slot numbers from the queues, so those are left free
free: cutpoint w:u_stage.g_ready*.u_ready.pop_data w:u_stage.u_discard.pop_data w:u_stage.u_wheel.u_miss.pop_data
count: cutpoint w:u_stage.g_ready*.u_ready.pop_data w:u_stage.u_discard.pop_data w:u_stage.u_wheel.u_miss.pop_data
flags: cutpoint w:u_stage.g_ready*.u_ready.pop_data w:u_stage.u_discard.pop_data w:u_stage.u_wheel.u_miss.pop_data
delete -output vgd_formal_stage/o:*
prep -top vgd_formal_stage

[files]
shrink_package.py
../../rtl/pkg/vgd_pkg.sv
../../rtl/inb/vgd_inb_pkg.sv
../../dv/macros/fakeregfile_64x64.sv
../../dv/macros/fakeregfile_128x64.sv
../../dv/macros/fakeregfile_32x46.sv
../../rtl/lib/vgd_ram_1r1w.sv
../../rtl/lib/vgd_ram_1p.sv
../../rtl/lib/vgd_fifo.sv
../../rtl/inb/vgd_inb_pick.sv
../../rtl/inb/vgd_inb_slot_fifo.sv
../../rtl/inb/vgd_inb_wheel.sv
../../rtl/inb/vgd_inb_stage.sv
vgd_formal_stage.sv
