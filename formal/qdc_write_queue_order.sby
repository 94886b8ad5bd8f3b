[tasks]
wq_wr_after_older_rd

[options]
mode bmc
depth 16

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D QDC_REDUCED qdc_pkg.sv qdc_find_first.sv qdc_ram_1r1w.sv qdc_wdata_buf.sv qdc_row_hit.sv qdc_age_matrix.sv qdc_wq_forward.sv qdc_write_queue.sv qdc_write_queue_formal.sv -G READ_MODEL=1 --top qdc_write_queue_formal
prep -top qdc_write_queue_formal
flatten
# The reduced build's 16 entries keep the bounded run short. Pins and line matches are
# left free, as the wait rows hold for any merge or forward decision. With the wait-row
# check taken out of the export, the property fails at step 8.
cutpoint w:u_dut.entry_pinned w:u_dut.install_match w:u_dut.lookup_match
chformal -assert -remove c:* c:wq_wr_after_older_rd %d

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
