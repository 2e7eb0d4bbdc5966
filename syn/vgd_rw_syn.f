// the read-write build: the read-only list, the write path and its top parameter
-GWRITE_PATH=1
-F vgd_ro_syn.f
-F ../rtl/wrp/wrp.f
