[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -DFORMAL --top nfe_bpu_equiv_top nfe_pkg.sv nfe_csr_if.sv nfe_redirect_if.sv nfe_bpu_ftq_if.sv nfe_train_if.sv nfe_bpu_equiv_stubs.sv nfe_bpu.sv nfe_bpu_mutant.sv nfe_bpu_equiv_top.sv
setundef -anyseq w:u_*.u_*.*_o %ci1
prep -top nfe_bpu_equiv_top
setundef -zero

[files]
../../../rtl/pkg/nfe_pkg.sv
../../../rtl/if/nfe_csr_if.sv
../../../rtl/if/nfe_redirect_if.sv
../../../rtl/if/nfe_bpu_ftq_if.sv
../../../rtl/if/nfe_train_if.sv
../../../rtl/bpu/nfe_bpu.sv
../../../build/equiv/nfe_bpu_mutant.sv
nfe_bpu_equiv_stubs.sv
nfe_bpu_equiv_top.sv
