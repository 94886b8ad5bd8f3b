[tasks]
wq_wr_after_older_rd

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D QDC_REDUCED qdc_pkg.sv qdc_find_first.sv qdc_ram_1r1w.sv qdc_wdata_buf.sv qdc_row_hit.sv qdc_age_matrix.sv qdc_wq_forward.sv qdc_write_queue.sv qdc_write_queue_formal.sv -G READ_MODEL=1 --top qdc_write_queue_formal
prep -top qdc_write_queue_formal
flatten
# The reduced build's 16 entries keep the induction short. Pins and line matches are left
# free, as the wait rows hold for any merge or forward decision. The step needs the ownership
# invariant and four more: the tracked read is in its entry's wait row, a pick in flight
# comes from a live entry with an empty wait row, data is read only after the WR, and the
# wrapper's models agree with the queue. With the wait-row check taken out of the export,
# the step fails wq_wr_pick_ready, and a bounded run fails it at step 4.
cutpoint w:u_dut.entry_pinned w:u_dut.install_match w:u_dut.lookup_match
chformal -assert -remove c:* c:wq_wr_after_older_rd c:wq_older_read_waits %u c:wq_wr_pick_ready %u c:wq_wr_sent_state %u c:wq_order_model %u c:wq_owner_invariant %u %d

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
