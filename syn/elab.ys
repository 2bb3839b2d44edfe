# Elaboration check: the whole design, no latch, loop, undriven or multiply driven net
read_slang -f rtl/sm_top.f --top sm_top
hierarchy -check -top sm_top
proc
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr
flatten
opt_clean
check -assert

# the rotation engine, read on its own
design -reset
read_slang -f rtl/sm_rot_top.f --top sm_rot_top
hierarchy -check -top sm_rot_top
proc
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr
flatten
opt_clean
check -assert
