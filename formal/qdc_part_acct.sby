[tasks]
acct_vt_within_span

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS qdc_pkg.sv qdc_part_order.sv qdc_part_acct.sv qdc_part_acct_formal.sv --top qdc_part_acct_formal
prep -top qdc_part_acct_formal
flatten
# The clamp holds for any increment and any Vmin, so both are left free and the charge,
# window and order logic drop out of the model.
cutpoint w:u_dut.vmin w:u_dut.increment_q
opt_clean
chformal -assert -remove c:* c:acct_vt_within_span %d

[files]
../rtl/qdc_pkg.sv
../rtl/qdc_part_order.sv
../rtl/qdc_part_acct.sv
qdc_part_acct_formal.sv
