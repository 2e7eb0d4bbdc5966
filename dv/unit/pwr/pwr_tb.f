../../../rtl/pkg/vgd_pkg.sv
../../../rtl/lib/vgd_reset_reg.sv
-F ../../../rtl/pwr/pwr.f
../../../rtl/pwr/vgd_pwr_checker.sv
../../../rtl/pwr/vgd_pwr_bind.sv
tb_pwr_top.sv
