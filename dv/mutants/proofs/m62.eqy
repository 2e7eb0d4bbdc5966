# m62: the pick of a port's owed epoch is read only when some epoch is owed, and then the loop sets it
[gold]
read_slang --top vgd_sgl_read gold/rtl/pkg/vgd_pkg.sv gold/rtl/sgl/vgd_sgl_pkg.sv gold/rtl/sgl/vgd_sgl_pick.sv gold/rtl/sgl/vgd_sgl_read.sv
prep -top vgd_sgl_read
memory_map

[gate]
read_slang --top vgd_sgl_read gate/rtl/pkg/vgd_pkg.sv gate/rtl/sgl/vgd_sgl_pkg.sv gate/rtl/sgl/vgd_sgl_pick.sv gate/rtl/sgl/vgd_sgl_read.sv
prep -top vgd_sgl_read
memory_map

# the pick itself differs while nothing is owed, and release_load would be cut free of the owed
# counts, so neither is matched and each partition of owed and release_epoch sees the whole cone.
[match vgd_sgl_read]
gold-nomatch owed_pick*
gold-nomatch release_load*
gate-nomatch owed_pick*
gate-nomatch release_load*

[strategy sat]
use sat
depth 5
