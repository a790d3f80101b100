rtl/common/nfe_ram_1rw.sv
rtl/common/nfe_sklansky_add.sv
