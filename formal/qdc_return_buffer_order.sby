[tasks]
rb_release_in_id_order

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS qdc_pkg.sv qdc_obs_pkg.sv qdc_ram_1r1w.sv qdc_rd_latency.sv qdc_return_buffer.sv qdc_return_buffer_formal.sv -G ENTRIES=3 --top qdc_return_buffer_formal
prep -top qdc_return_buffer_formal
chformal -assert -remove c:* c:rb_release_in_id_order %d

[files]
../rtl/qdc_pkg.sv
../rtl/qdc_obs_pkg.sv
../rtl/qdc_ram_1r1w.sv
../rtl/qdc_rd_latency.sv
../rtl/qdc_return_buffer.sv
qdc_return_buffer_formal.sv
