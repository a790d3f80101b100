[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -G DEPTH=20 --top nfe_ftq_formal_top nfe_pkg.sv nfe_redirect_if.sv nfe_bpu_ftq_if.sv nfe_ftq_fetch_if.sv nfe_ftq_rd_if.sv nfe_ftq_ctrl_if.sv nfe_ram_1r1w.sv nfe_ftq.sv nfe_ftq_chk.sv nfe_ftq_formal_top.sv
prep -top nfe_ftq_formal_top
setundef -undriven -anyseq

[files]
../../rtl/pkg/nfe_pkg.sv
../../rtl/if/nfe_redirect_if.sv
../../rtl/if/nfe_bpu_ftq_if.sv
../../rtl/if/nfe_ftq_fetch_if.sv
../../rtl/if/nfe_ftq_rd_if.sv
../../rtl/if/nfe_ftq_ctrl_if.sv
../../rtl/common/nfe_ram_1r1w.sv
../../rtl/ftq/nfe_ftq.sv
../../dv/checkers/nfe_ftq_chk.sv
nfe_ftq_formal_top.sv
