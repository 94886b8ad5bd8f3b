[tasks]
fwd_in_lookup_order

[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS qdc_pkg.sv qdc_find_first.sv qdc_wq_forward.sv qdc_wq_forward_formal.sv --top qdc_wq_forward_formal
prep -top qdc_wq_forward_formal
chformal -assert -remove c:* c:fwd_in_lookup_order c:fwd_pair_invariant %u %d

[files]
../rtl/qdc_pkg.sv
../rtl/qdc_find_first.sv
../rtl/qdc_wq_forward.sv
qdc_wq_forward_formal.sv
