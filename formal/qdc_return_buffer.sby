[tasks]
rb_release_once
rb_beat_matches_release

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS qdc_pkg.sv qdc_obs_pkg.sv qdc_ram_1r1w.sv qdc_rd_latency.sv qdc_return_buffer.sv qdc_return_buffer_formal.sv --top qdc_return_buffer_formal
prep -top qdc_return_buffer_formal
rb_release_once: chformal -assert -remove c:* c:rb_release_once %d
rb_beat_matches_release: chformal -assert -remove c:* c:rb_beat_matches_release %d

[files]
../rtl/qdc_pkg.sv
../rtl/qdc_obs_pkg.sv
../rtl/qdc_ram_1r1w.sv
../rtl/qdc_rd_latency.sv
../rtl/qdc_return_buffer.sv
qdc_return_buffer_formal.sv
