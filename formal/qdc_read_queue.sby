[tasks]
rq_alloc_free_entry
rq_release_once

[options]
mode prove
depth 5

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS qdc_pkg.sv qdc_row_hit.sv qdc_age_matrix.sv qdc_read_queue.sv qdc_read_queue_formal.sv --top qdc_read_queue_formal
prep -top qdc_read_queue_formal
rq_alloc_free_entry: chformal -assert -remove c:* c:rq_alloc_free_entry c:rq_owner_invariant %u %d
rq_release_once: chformal -assert -remove c:* c:rq_release_once c:rq_owner_invariant %u %d

[files]
../rtl/qdc_pkg.sv
../rtl/qdc_row_hit.sv
../rtl/qdc_age_matrix.sv
../rtl/qdc_read_queue.sv
qdc_read_queue_formal.sv
