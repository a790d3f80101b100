read_slang --top nfe_top -f rtl/nfe.f
hierarchy -check -top nfe_top
proc
flatten
opt_clean

# no latch
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr

# no combinational loop, undriven or multiply driven net
check -assert

stat -top nfe_top
