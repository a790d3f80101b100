rtl/decode/nfe_isa_pkg.sv
rtl/decode/nfe_predecode.sv
rtl/decode/nfe_align.sv
rtl/decode/nfe_rvc_expand.sv
rtl/decode/nfe_decode_slot.sv
rtl/decode/nfe_decode.sv
