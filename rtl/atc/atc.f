vgd_atc_pkg.sv
vgd_atc_array.sv
vgd_atc_utlb.sv
vgd_atc_read.sv
vgd_atc_epoch.sv
vgd_atc_pin.sv
vgd_atc_fill.sv
vgd_atc_walk.sv
vgd_atc_miss.sv
vgd_atc_victim.sv
vgd_atc_rerequest.sv
vgd_atc_lookup.sv
vgd_atc_agent.sv
vgd_atc_answer.sv
vgd_atc.sv
