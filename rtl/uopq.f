rtl/uopq/nfe_uopq_decode_stage.sv
rtl/uopq/nfe_uopq_output_gate.sv
rtl/uopq/nfe_uopq.sv
