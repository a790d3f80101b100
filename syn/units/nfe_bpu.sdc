# FTQ bypass: the s0 block leaves by 1,500 ps, since the s1 override gates the s0 write, and the
# bypass select of nfe_ftq and the I-cache launch take the remaining 1,000 ps
set_output_delay -clock core_clk -max 1000 [get_ports {ftq_s0_wr_o ftq_s0_start_o* ftq_s0_pred_o*}]

# repair read: the entry named by the redirect arrives at 800 ps from the FTQ read
set_input_delay -clock core_clk -max 800 [get_ports {ftq_repair_start_i* ftq_repair_pred_i* ftq_repair_snap_i*}]
