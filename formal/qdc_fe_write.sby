[tasks]
fe_write_b_has_write
fe_write_b_in_order

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS qdc_pkg.sv qdc_addr_map.sv qdc_part_credit.sv qdc_fe_write.sv qdc_fe_write_formal.sv --top qdc_fe_write_formal
prep -top qdc_fe_write_formal
fe_write_b_has_write: chformal -assert -remove c:* c:fe_write_b_has_write c:fe_write_b_fifo_invariant %u %d
fe_write_b_in_order: chformal -assert -remove c:* c:fe_write_b_in_order c:fe_write_b_fifo_invariant %u %d

[files]
../rtl/qdc_pkg.sv
../rtl/qdc_addr_map.sv
../rtl/qdc_part_credit.sv
../rtl/qdc_fe_write.sv
qdc_fe_write_formal.sv
