vgd_atc_array.sv
vgd_atc_utlb.sv
vgd_atc_epoch.sv
vgd_atc_pin.sv
vgd_atc_miss.sv
vgd_atc.sv
