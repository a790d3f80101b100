[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DFORMAL --top nfe_ctrl_formal_top nfe_pkg.sv nfe_correction_if.sv nfe_redirect_if.sv nfe_ftq_ctrl_if.sv nfe_train_if.sv nfe_ctrl_train.sv nfe_ctrl.sv nfe_ctrl_chk.sv nfe_ctrl_formal_top.sv
prep -top nfe_ctrl_formal_top
setundef -undriven -anyseq

[files]
../../rtl/pkg/nfe_pkg.sv
../../rtl/if/nfe_correction_if.sv
../../rtl/if/nfe_redirect_if.sv
../../rtl/if/nfe_ftq_ctrl_if.sv
../../rtl/if/nfe_train_if.sv
../../rtl/ctrl/nfe_ctrl_train.sv
../../rtl/ctrl/nfe_ctrl.sv
../../dv/checkers/nfe_ctrl_chk.sv
nfe_ctrl_formal_top.sv
