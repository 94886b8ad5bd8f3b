[tasks]
apb_access_not_replayed
apb_access_fields_held
apb_okay_after_access

[options]
mode prove
multiclock on

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS qdc_pkg.sv qdc_obs_pkg.sv qdc_regs_pkg.sv qdc_sync.sv qdc_reset_sync.sv qdc_apb_slave.sv qdc_regs_cfg.sv qdc_regs_obs.sv qdc_regs.sv qdc_regs_formal.sv --top qdc_regs_formal
prep -top qdc_regs_formal
apb_access_not_replayed: chformal -assert -remove c:* c:apb_access_not_replayed %d
apb_access_fields_held: chformal -assert -remove c:* c:apb_access_fields_held %d
apb_okay_after_access: chformal -assert -remove c:* c:apb_okay_after_access %d

[files]
../rtl/qdc_pkg.sv
../rtl/qdc_obs_pkg.sv
../rtl/qdc_regs_pkg.sv
../rtl/qdc_sync.sv
../rtl/qdc_reset_sync.sv
../rtl/qdc_apb_slave.sv
../rtl/qdc_regs_cfg.sv
../rtl/qdc_regs_obs.sv
../rtl/qdc_regs.sv
qdc_regs_formal.sv
