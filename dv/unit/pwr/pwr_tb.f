../../../rtl/pkg/vgd_pkg.sv
-F ../../../rtl/pwr/pwr.f
../../../rtl/pwr/vgd_pwr_checker.sv
../../../rtl/pwr/vgd_pwr_bind.sv
tb_pwr_top.sv
