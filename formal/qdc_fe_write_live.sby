[tasks]
fe_write_b_within_bound

[options]
mode bmc
depth 28

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS qdc_pkg.sv qdc_addr_map.sv qdc_part_credit.sv qdc_fe_write.sv qdc_fe_write_formal.sv -G FAIR=1 --top qdc_fe_write_formal
prep -top qdc_fe_write_formal
chformal -assert -remove c:* c:fe_write_b_within_bound %d

[files]
../rtl/qdc_pkg.sv
../rtl/qdc_addr_map.sv
../rtl/qdc_part_credit.sv
../rtl/qdc_fe_write.sv
qdc_fe_write_formal.sv
