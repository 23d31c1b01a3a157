hierarchy -check -top tvr_top
proc
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
flatten
opt_clean
check -assert -noinit
