rtl/uopq/nfe_uopq.sv
