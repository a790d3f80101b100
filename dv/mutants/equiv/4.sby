[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -DFORMAL --top nfe_ctrl_train_equiv_top nfe_pkg.sv nfe_train_if.sv nfe_ctrl_train.sv nfe_ctrl_train_mutant.sv nfe_ctrl_train_equiv_top.sv
prep -top nfe_ctrl_train_equiv_top
setundef -undriven -zero

[files]
../../../rtl/pkg/nfe_pkg.sv
../../../rtl/if/nfe_train_if.sv
../../../rtl/ctrl/nfe_ctrl_train.sv
../../../build/equiv/nfe_ctrl_train_mutant.sv
nfe_ctrl_train_equiv_top.sv
