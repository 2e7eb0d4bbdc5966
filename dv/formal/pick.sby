[tasks]
pick_grant
pick_wait

[options]
timeout 280
mode prove

[engines]
abc pdr

[script]
pick_grant: read_slang -D FORMAL -D PROP_PICK_GRANT -G WIDTH=32 -G SGL_PICK=1 vgd_sgl_pick.sv vgd_rr_arbiter.sv vgd_formal_arbiter.sv --top vgd_formal_arbiter
pick_wait: read_slang -D FORMAL -D PROP_PICK_WAIT -G WIDTH=32 -G SGL_PICK=1 vgd_sgl_pick.sv vgd_rr_arbiter.sv vgd_formal_arbiter.sv --top vgd_formal_arbiter
prep -top vgd_formal_arbiter

[files]
../../rtl/sgl/vgd_sgl_pick.sv
../../rtl/lib/vgd_rr_arbiter.sv
vgd_formal_arbiter.sv
