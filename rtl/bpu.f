rtl/bpu/nfe_ubtb.sv
rtl/bpu/nfe_btb.sv
rtl/bpu/nfe_tage_hist.sv
rtl/bpu/nfe_succ.sv
rtl/bpu/nfe_tage.sv
rtl/bpu/nfe_ras_ind.sv
rtl/bpu/nfe_bpu.sv
