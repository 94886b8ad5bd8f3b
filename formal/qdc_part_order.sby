[tasks]
lag_hold_leaves_one
lag_stop_within_hold

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS qdc_pkg.sv qdc_part_order.sv qdc_part_order_formal.sv -G VT_W=8 --top qdc_part_order_formal
prep -top qdc_part_order_formal
lag_hold_leaves_one: chformal -assert -remove c:* c:lag_hold_leaves_one %d
lag_stop_within_hold: chformal -assert -remove c:* c:lag_stop_within_hold %d

[files]
../rtl/qdc_pkg.sv
../rtl/qdc_part_order.sv
qdc_part_order_formal.sv
