hierarchy -check -top arx_top
proc

# no inferred latch
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr t:$_DLATCH_* t:$_SR_*

# no loop, undriven or multiply driven net
check -assert
