rtl/pkg/nfe_pkg.sv
rtl/if/nfe_csr_if.sv
rtl/if/nfe_redirect_if.sv
rtl/if/nfe_bpu_ftq_if.sv
rtl/if/nfe_train_if.sv
rtl/common/nfe_ram_1rw.sv
rtl/common/nfe_ram_1r1w.sv
-f rtl/bpu.f
rtl/ctrl/nfe_ctrl_train.sv
dv/checkers/nfe_bpu_chk.sv
dv/checkers/nfe_ubtb_chk.sv
dv/checkers/nfe_ras_ind_chk.sv
dv/checkers/nfe_tage_hist_chk.sv
dv/tb/bpu/nfe_bpu_tb.sv
