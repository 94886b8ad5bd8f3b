[tasks]
credit_total_within_size
credit_counts_match
credit_pool_not_negative

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS qdc_pkg.sv qdc_part_credit.sv qdc_part_credit_formal.sv --top qdc_part_credit_formal
prep -top qdc_part_credit_formal
credit_total_within_size: chformal -assert -remove c:* c:credit_total_within_size %d
credit_counts_match: chformal -assert -remove c:* c:credit_counts_match %d
credit_pool_not_negative: chformal -assert -remove c:* c:credit_pool_not_negative %d

[files]
../rtl/qdc_pkg.sv
../rtl/qdc_part_credit.sv
qdc_part_credit_formal.sv
