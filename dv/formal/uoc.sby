[options]
mode bmc
depth 8

[engines]
smtbmc yices

[script]
read_slang -DFORMAL --top nfe_uoc_formal_top nfe_pkg.sv nfe_redirect_if.sv nfe_inval_if.sv nfe_uoc_lookup_if.sv nfe_uoc_align_if.sv nfe_uop_wr_if.sv nfe_uoc_pkg.sv nfe_ram_1r1w.sv nfe_uoc_tags.sv nfe_uoc_cover.sv nfe_uoc_decide.sv nfe_uoc_build.sv nfe_uoc_formal_top.sv
prep -top nfe_uoc_formal_top
setundef -undriven -anyseq

[files]
../../rtl/pkg/nfe_pkg.sv
../../rtl/if/nfe_redirect_if.sv
../../rtl/if/nfe_inval_if.sv
../../rtl/if/nfe_uoc_lookup_if.sv
../../rtl/if/nfe_uoc_align_if.sv
../../rtl/if/nfe_uop_wr_if.sv
../../rtl/uoc/nfe_uoc_pkg.sv
../../rtl/common/nfe_ram_1r1w.sv
../../rtl/uoc/nfe_uoc_tags.sv
../../rtl/uoc/nfe_uoc_cover.sv
../../rtl/uoc/nfe_uoc_decide.sv
../../rtl/uoc/nfe_uoc_build.sv
nfe_uoc_formal_top.sv
