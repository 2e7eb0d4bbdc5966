split/vgd_split_checker.sv
split/vgd_split_bind.sv
sub/vgd_sub_checker.sv
sub/vgd_sub_bind.sv
