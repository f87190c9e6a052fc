read_slang -f rtl/mpf_sim.f --top mpf_top
hierarchy -check -top mpf_top
proc
flatten
opt_clean
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr
check -assert -noinit
