[tasks]
drain_wrs_within_batch
drain_batch_sends_wr

[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS qdc_pkg.sv qdc_sched_drain.sv qdc_sched_drain_formal.sv --top qdc_sched_drain_formal
prep -top qdc_sched_drain_formal
drain_wrs_within_batch: chformal -assert -remove c:* c:drain_wrs_within_batch c:drain_count_invariant %u %d
drain_batch_sends_wr: chformal -assert -remove c:* c:drain_batch_sends_wr c:drain_forced_not_held c:drain_sent_count %u %u %d

[files]
../rtl/qdc_pkg.sv
../rtl/qdc_sched_drain.sv
qdc_sched_drain_formal.sv
