rtl/common/nfe_ram_1rw.sv
rtl/common/nfe_ram_1r1w.sv
rtl/common/nfe_sklansky_add.sv
rtl/common/nfe_fifo.sv
rtl/common/nfe_arb_rr.sv
