[tasks]
wq_alloc_free_entry
wq_release_once

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D QDC_REDUCED qdc_pkg.sv qdc_find_first.sv qdc_ram_1r1w.sv qdc_wdata_buf.sv qdc_row_hit.sv qdc_age_matrix.sv qdc_wq_forward.sv qdc_write_queue.sv qdc_write_queue_formal.sv --top qdc_write_queue_formal
prep -top qdc_write_queue_formal
flatten
# The reduced build's 16 entries keep the induction short. Pins and line matches are left
# free, as ownership holds for any value of them.
cutpoint w:u_dut.entry_pinned w:u_dut.install_match w:u_dut.lookup_match
wq_alloc_free_entry: chformal -assert -remove c:* c:wq_alloc_free_entry c:wq_owner_invariant %u %d
wq_release_once: chformal -assert -remove c:* c:wq_release_once c:wq_owner_invariant %u %d

[files]
../rtl/qdc_pkg.sv
../rtl/qdc_find_first.sv
../rtl/qdc_ram_1r1w.sv
../rtl/qdc_wdata_buf.sv
../rtl/qdc_row_hit.sv
../rtl/qdc_age_matrix.sv
../rtl/qdc_wq_forward.sv
../rtl/qdc_write_queue.sv
qdc_write_queue_formal.sv
