`verilator_config
// The package holds the whole register map and geometry; some constants serve only software and later units.
lint_off -rule UNUSEDPARAM -file "*/qdc_pkg.sv"
