[tasks]
rb_release_within_bound

[options]
mode bmc
depth 28

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS qdc_pkg.sv qdc_obs_pkg.sv qdc_ram_1r1w.sv qdc_rd_latency.sv qdc_return_buffer.sv qdc_return_buffer_formal.sv -G ENTRIES=3 -G LEN_W=1 -G FAIR=1 --top qdc_return_buffer_formal
prep -top qdc_return_buffer_formal
chformal -assert -remove c:* c:rb_release_within_bound %d

[files]
../rtl/qdc_pkg.sv
../rtl/qdc_obs_pkg.sv
../rtl/qdc_ram_1r1w.sv
../rtl/qdc_rd_latency.sv
../rtl/qdc_return_buffer.sv
qdc_return_buffer_formal.sv
