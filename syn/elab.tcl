yosys -import

set top nfe_top
read_slang --top $top -f rtl/nfe.f
hierarchy -check -top $top
proc
flatten
opt_clean

# no latch
select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr

# no combinational loop, undriven or multiply driven net
check -assert

stat -top $top
