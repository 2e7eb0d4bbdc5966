[tasks]
sgl_ownership ownership
sgl_order order
sgl_length length
sgl_reach reach

[options]
timeout 900
ownership: mode prove
ownership: depth 1
order: mode bmc
order: depth 29
length: mode bmc
length: depth 31
reach: mode cover
reach: depth 31

[engines]
ownership: smtbmc --nomem yices
order: abc bmc3
length: smtbmc --nomem bitwuzla
reach: smtbmc --nomem yices

[script]
exec -expect-return 0 -- python3 shrink_package.py vgd_pkg.sv SGL_SLOTS=2 SGL_SLOT_W=1 SGL_DRIVE_SLOTS=1 NUM_DRIVES=2 DRIVE_W=1 CLIENT_ID_W=2
ownership: read_slang -D FORMAL -D SGL_INVARIANTS -D PROP_SGL_OWNERSHIP vgd_pkg.sv vgd_cfg_if.sv vgd_sgl_if.sv vgd_xlate_if.sv vgd_stream_if.sv vgd_axi_rd_if.sv vgd_reset_reg.sv vgd_ram_1r1w.sv vgd_rr_arbiter.sv vgd_sgl_pkg.sv vgd_sgl_pick.sv vgd_sgl_scan.sv vgd_sgl_decode.sv vgd_sgl_read.sv vgd_sgl.sv vgd_formal_sgl.sv --top vgd_formal_sgl
order: read_slang -D FORMAL -D SGL_MIRROR -D PROP_SGL_ORDER vgd_pkg.sv vgd_cfg_if.sv vgd_sgl_if.sv vgd_xlate_if.sv vgd_stream_if.sv vgd_axi_rd_if.sv vgd_reset_reg.sv vgd_ram_1r1w.sv vgd_rr_arbiter.sv vgd_sgl_pkg.sv vgd_sgl_pick.sv vgd_sgl_scan.sv vgd_sgl_decode.sv vgd_sgl_read.sv vgd_sgl.sv vgd_formal_sgl.sv --top vgd_formal_sgl
length: read_slang -D FORMAL -D SGL_MIRROR -D PROP_SGL_LENGTH vgd_pkg.sv vgd_cfg_if.sv vgd_sgl_if.sv vgd_xlate_if.sv vgd_stream_if.sv vgd_axi_rd_if.sv vgd_reset_reg.sv vgd_ram_1r1w.sv vgd_rr_arbiter.sv vgd_sgl_pkg.sv vgd_sgl_pick.sv vgd_sgl_scan.sv vgd_sgl_decode.sv vgd_sgl_read.sv vgd_sgl.sv vgd_formal_sgl.sv --top vgd_formal_sgl
reach: read_slang -D FORMAL -D SGL_MIRROR -D SGL_COVER vgd_pkg.sv vgd_cfg_if.sv vgd_sgl_if.sv vgd_xlate_if.sv vgd_stream_if.sv vgd_axi_rd_if.sv vgd_reset_reg.sv vgd_ram_1r1w.sv vgd_rr_arbiter.sv vgd_sgl_pkg.sv vgd_sgl_pick.sv vgd_sgl_scan.sv vgd_sgl_decode.sv vgd_sgl_read.sv vgd_sgl.sv vgd_formal_sgl.sv --top vgd_formal_sgl
# the beat buffers are read back from the wrapper's narrow copy, or left free where slot
# ownership needs none of their contents
cutpoint w:u_sgl.u_buffer_mem.read_data w:u_sgl.u_buffer_up.read_data
# ownership needs no byte counts, segment addresses or window compare
ownership: cutpoint w:u_sgl.g_scan*.u_scan.left w:u_sgl.g_scan*.u_scan.done_remaining w:u_sgl.g_scan*.u_scan.done_segment_addr w:u_sgl.g_scan*.u_scan.done_segment_bytes w:u_sgl.g_scan*.u_scan.done_segment_last w:u_sgl.u_read.rsp_local
delete -output vgd_formal_sgl/o:*
prep -top vgd_formal_sgl

[files]
shrink_package.py
../../rtl/pkg/vgd_pkg.sv
../../rtl/if/vgd_cfg_if.sv
../../rtl/if/vgd_sgl_if.sv
../../rtl/if/vgd_xlate_if.sv
../../rtl/if/vgd_stream_if.sv
../../rtl/if/vgd_axi_rd_if.sv
../../rtl/lib/vgd_reset_reg.sv
../../rtl/lib/vgd_ram_1r1w.sv
../../rtl/lib/vgd_rr_arbiter.sv
../../rtl/sgl/vgd_sgl_pkg.sv
../../rtl/sgl/vgd_sgl_pick.sv
../../rtl/sgl/vgd_sgl_scan.sv
../../rtl/sgl/vgd_sgl_decode.sv
../../rtl/sgl/vgd_sgl_read.sv
../../rtl/sgl/vgd_sgl.sv
vgd_formal_sgl.sv
