rtl/ftq/nfe_ftq.sv
