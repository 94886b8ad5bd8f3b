# Elaboration check of the whole design, run from the repository root.
read_slang -f rtl/qdc_ddrc.f --top qdc_ddrc --unroll-limit 100000
hierarchy -check -top qdc_ddrc
proc
flatten
opt_clean

# Loops, conflicting drivers, undriven wires and latches
check -assert -nolatches
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr
