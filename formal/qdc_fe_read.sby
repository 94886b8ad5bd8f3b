[tasks]
fe_read_index_free
fe_read_install_matches

[options]
mode prove
fe_read_index_free: depth 4

[engines]
fe_read_index_free: smtbmc yices
fe_read_install_matches: abc pdr

[script]
read_slang -D SYNTHESIS qdc_pkg.sv qdc_addr_map.sv qdc_part_credit.sv qdc_fe_read.sv qdc_fe_read_formal.sv --top qdc_fe_read_formal
prep -top qdc_fe_read_formal
fe_read_index_free: chformal -assert -remove c:* c:fe_read_index_free c:fe_read_free_list_invariant %u %d
fe_read_install_matches: chformal -assert -remove c:* c:fe_read_install_matches %d

[files]
../rtl/qdc_pkg.sv
../rtl/qdc_addr_map.sv
../rtl/qdc_part_credit.sv
../rtl/qdc_fe_read.sv
qdc_fe_read_formal.sv
