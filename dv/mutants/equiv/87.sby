[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL -DROW_87 -G SETS=16 -G WAYS=6 --top nfe_uoc_build_equiv_top nfe_pkg.sv nfe_redirect_if.sv nfe_inval_if.sv nfe_uop_wr_if.sv nfe_uoc_pkg.sv nfe_uoc_build.sv nfe_uoc_build_mutant.sv nfe_uoc_build_equiv_top.sv
prep -top nfe_uoc_build_equiv_top
setundef -undriven -zero

[files]
../../../rtl/pkg/nfe_pkg.sv
../../../rtl/if/nfe_redirect_if.sv
../../../rtl/if/nfe_inval_if.sv
../../../rtl/if/nfe_uop_wr_if.sv
../../../rtl/uoc/nfe_uoc_pkg.sv
../../../rtl/uoc/nfe_uoc_build.sv
../../../build/equiv/nfe_uoc_build_mutant.sv
nfe_uoc_build_equiv_top.sv
