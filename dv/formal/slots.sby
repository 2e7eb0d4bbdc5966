[tasks]
slot_order

[options]
timeout 280
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -D PROP_SLOT_ORDER vgd_inb_slot_fifo.sv vgd_formal_slots.sv --top vgd_formal_slots
prep -top vgd_formal_slots

[files]
../../rtl/inb/vgd_inb_slot_fifo.sv
vgd_formal_slots.sv
