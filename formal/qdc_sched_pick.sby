[tasks]
pick_oldest_first

[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS qdc_pkg.sv qdc_any_two.sv qdc_sched_select.sv qdc_sched_pick.sv qdc_sched_first.sv qdc_sched_pick_formal.sv --top qdc_sched_pick_formal
prep -top qdc_sched_pick_formal
chformal -assert -remove c:* c:pick_oldest_first %d

[files]
../rtl/qdc_pkg.sv
../rtl/qdc_any_two.sv
../rtl/qdc_sched_select.sv
../rtl/qdc_sched_pick.sv
../rtl/qdc_sched_first.sv
qdc_sched_pick_formal.sv
