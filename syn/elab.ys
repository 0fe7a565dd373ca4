# Elaboration checks run by make elab after each read_slang, flat or with the hierarchy kept
hierarchy -check -top sn_top
proc
opt_clean
check -assert
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
stat
