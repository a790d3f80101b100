dv/checkers/nfe_align_chk.sv
dv/checkers/nfe_bpu_chk.sv
dv/checkers/nfe_ctrl_chk.sv
dv/checkers/nfe_decode_chk.sv
dv/checkers/nfe_ftq_chk.sv
dv/checkers/nfe_icache_chk.sv
dv/checkers/nfe_itlb_chk.sv
dv/checkers/nfe_ras_ind_chk.sv
dv/checkers/nfe_tage_hist_chk.sv
dv/checkers/nfe_ubtb_chk.sv
dv/checkers/nfe_uopq_chk.sv
dv/checkers/nfe_fifo_chk.sv
dv/checkers/nfe_arb_rr_chk.sv
dv/checkers/nfe_succ_chk.sv
dv/checkers/nfe_uoc_chk.sv
dv/checkers/nfe_top_chk.sv
