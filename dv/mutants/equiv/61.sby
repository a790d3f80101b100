[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL --top nfe_tage_equiv_top nfe_pkg.sv nfe_csr_if.sv nfe_redirect_if.sv nfe_bpu_ftq_if.sv nfe_train_if.sv nfe_ram_1rw_free.sv nfe_ram_1r1w_free.sv nfe_ubtb.sv nfe_btb.sv nfe_tage_hist.sv nfe_succ.sv nfe_tage.sv nfe_ras_ind.sv nfe_bpu.sv nfe_tage_mutant.sv nfe_tage_equiv_top.sv
prep -top nfe_tage_equiv_top
setundef -undriven -anyseq

[files]
../../../rtl/pkg/nfe_pkg.sv
../../../rtl/if/nfe_csr_if.sv
../../../rtl/if/nfe_redirect_if.sv
../../../rtl/if/nfe_bpu_ftq_if.sv
../../../rtl/if/nfe_train_if.sv
nfe_ram_1rw_free.sv
nfe_ram_1r1w_free.sv
../../../rtl/bpu/nfe_ubtb.sv
../../../rtl/bpu/nfe_btb.sv
../../../rtl/bpu/nfe_tage_hist.sv
../../../rtl/bpu/nfe_succ.sv
../../../rtl/bpu/nfe_tage.sv
../../../rtl/bpu/nfe_ras_ind.sv
../../../rtl/bpu/nfe_bpu.sv
../../../build/equiv/nfe_tage_mutant.sv
nfe_tage_equiv_top.sv
