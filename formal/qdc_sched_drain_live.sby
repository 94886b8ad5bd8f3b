[tasks]
drain_batch_ends

[options]
mode bmc
depth 32

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS qdc_pkg.sv qdc_sched_drain.sv qdc_sched_drain_formal.sv -G FAIR=1 --top qdc_sched_drain_formal
prep -top qdc_sched_drain_formal
chformal -assert -remove c:* c:drain_batch_ends %d

[files]
../rtl/qdc_pkg.sv
../rtl/qdc_sched_drain.sv
qdc_sched_drain_formal.sv
