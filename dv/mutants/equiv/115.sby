[tasks]
reset
steady

[options]
reset: mode bmc
reset: depth 3
steady: mode prove
steady: depth 1

[engines]
smtbmc bitwuzla

[script]
reset: read_slang -DFORMAL -DRESET --top nfe_decode_equiv_top nfe_pkg.sv nfe_redirect_if.sv nfe_inst_if.sv nfe_uop_wr_if.sv nfe_isa_pkg.sv nfe_rvc_expand.sv nfe_decode_slot.sv nfe_sklansky_add.sv nfe_decode.sv nfe_decode_mutant.sv nfe_decode_equiv_top.sv
steady: read_slang -DFORMAL --top nfe_decode_equiv_top nfe_pkg.sv nfe_redirect_if.sv nfe_inst_if.sv nfe_uop_wr_if.sv nfe_isa_pkg.sv nfe_rvc_expand.sv nfe_decode_slot.sv nfe_sklansky_add.sv nfe_decode.sv nfe_decode_mutant.sv nfe_decode_equiv_top.sv
prep -top nfe_decode_equiv_top
setundef -undriven -zero

[files]
../../../rtl/pkg/nfe_pkg.sv
../../../rtl/if/nfe_redirect_if.sv
../../../rtl/if/nfe_inst_if.sv
../../../rtl/if/nfe_uop_wr_if.sv
../../../rtl/decode/nfe_isa_pkg.sv
../../../rtl/decode/nfe_rvc_expand.sv
../../../rtl/decode/nfe_decode_slot.sv
../../../rtl/common/nfe_sklansky_add.sv
../../../rtl/decode/nfe_decode.sv
../../../build/equiv/nfe_decode_mutant.sv
nfe_decode_equiv_top.sv
