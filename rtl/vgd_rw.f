-GWRITE_PATH=1
-F common.f
-F wrp/wrp.f
