[tasks]
arb_grant
arb_wait

[options]
timeout 280
mode prove

[engines]
abc pdr

[script]
arb_grant: read_slang -D FORMAL -D PROP_ARB_GRANT vgd_rr_arbiter.sv vgd_formal_arbiter.sv --top vgd_formal_arbiter
arb_wait: read_slang -D FORMAL -D PROP_ARB_WAIT vgd_rr_arbiter.sv vgd_formal_arbiter.sv --top vgd_formal_arbiter
prep -top vgd_formal_arbiter

[files]
../../rtl/lib/vgd_rr_arbiter.sv
vgd_formal_arbiter.sv
