# Elaboration check of the whole design: no latch, loop, undriven or multiply driven net
read_slang -f rtl/sfr_top.f --top sfr_top
hierarchy -check -top sfr_top
proc
flatten
opt_clean
check -assert
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
