# m53: the wheel index is nine bits and the timeout 256, so now + 256 and now - 256 are one value
[gold]
read_slang --top vgd_inb_wheel gold/rtl/pkg/vgd_pkg.sv gold/rtl/inb/vgd_inb_pkg.sv gold/rtl/lib/vgd_fifo.sv gold/rtl/lib/vgd_ram_1r1w.sv gold/rtl/inb/vgd_inb_wheel.sv
prep -top vgd_inb_wheel
memory_map

[gate]
read_slang --top vgd_inb_wheel gate/rtl/pkg/vgd_pkg.sv gate/rtl/inb/vgd_inb_pkg.sv gate/rtl/lib/vgd_fifo.sv gate/rtl/lib/vgd_ram_1r1w.sv gate/rtl/inb/vgd_inb_wheel.sv
prep -top vgd_inb_wheel
memory_map

[strategy sat]
use sat
depth 5
