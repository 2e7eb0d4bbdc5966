vgd_ring_check.sv
vgd_ring_rid_pool.sv
vgd_ring_fetch.sv
vgd_ring_out.sv
vgd_ring.sv
