[tasks]
epoch_count
epoch_advance

[options]
timeout 280
mode prove

[engines]
abc pdr

[script]
epoch_count: read_slang -D FORMAL -D PROP_EPOCH_COUNT vgd_pkg.sv vgd_atc_epoch.sv vgd_formal_epoch.sv --top vgd_formal_epoch
epoch_advance: read_slang -D FORMAL -D PROP_EPOCH_ADVANCE vgd_pkg.sv vgd_atc_epoch.sv vgd_formal_epoch.sv --top vgd_formal_epoch
prep -top vgd_formal_epoch

[files]
../../rtl/pkg/vgd_pkg.sv
../../rtl/atc/vgd_atc_epoch.sv
vgd_formal_epoch.sv
