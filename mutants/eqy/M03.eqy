# M03 against the unchanged address map. scripts/mutants.py places the mutated copy under build/mutants/M03.
[gold]
read_slang rtl/qdc_pkg.sv rtl/qdc_addr_map.sv --top qdc_addr_map
prep -top qdc_addr_map

[gate]
read_slang build/mutants/M03/rtl/qdc_pkg.sv build/mutants/M03/rtl/qdc_addr_map.sv --top qdc_addr_map
prep -top qdc_addr_map

[strategy sat]
use sat
depth 1
