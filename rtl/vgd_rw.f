-GWRITE_PATH=1
-F common.f
-F wrp/wrp.f
-F ../dv/macros/macros.f
