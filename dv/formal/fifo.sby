[tasks]
fifo_order

[options]
timeout 280
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -D PROP_FIFO_ORDER vgd_fifo.sv vgd_formal_fifo.sv --top vgd_formal_fifo
prep -top vgd_formal_fifo

[files]
../../rtl/lib/vgd_fifo.sv
vgd_formal_fifo.sv
