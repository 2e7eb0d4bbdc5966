[tasks]
cut_order

[options]
timeout 280
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -D PROP_CUT_ORDER vgd_pkg.sv vgd_stream_if.sv vgd_tag_if.sv vgd_fifo.sv vgd_split_out.sv vgd_formal_cut.sv --top vgd_formal_cut
prep -top vgd_formal_cut

[files]
../../rtl/pkg/vgd_pkg.sv
../../rtl/if/vgd_stream_if.sv
../../rtl/if/vgd_tag_if.sv
../../rtl/lib/vgd_fifo.sv
../../rtl/split/vgd_split_out.sv
vgd_formal_cut.sv
