[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -G DEPTH=24 --top nfe_uopq_formal_top nfe_pkg.sv nfe_redirect_if.sv nfe_uopq_wr_if.sv nfe_uopq_output_gate.sv nfe_uopq.sv nfe_uopq_chk.sv nfe_uopq_formal_top.sv
prep -top nfe_uopq_formal_top
setundef -undriven -anyseq

[files]
../../rtl/pkg/nfe_pkg.sv
../../rtl/if/nfe_redirect_if.sv
../../rtl/if/nfe_uopq_wr_if.sv
../../rtl/uopq/nfe_uopq_output_gate.sv
../../rtl/uopq/nfe_uopq.sv
../../dv/checkers/nfe_uopq_chk.sv
nfe_uopq_formal_top.sv
