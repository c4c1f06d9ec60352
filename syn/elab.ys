# Elaboration check of the whole design: no latch, loop, undriven or multiply driven net
read_slang -f rtl/nd_fabric_debug.f --top nd_fabric_debug --unroll-limit=100000
hierarchy -check -top nd_fabric_debug
proc
opt_clean
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
check -assert
stat
