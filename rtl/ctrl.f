rtl/ctrl/nfe_ctrl_train.sv
rtl/ctrl/nfe_ctrl.sv
