# FTQ bypass: the block that s0 writes reaches the fetch side in the same cycle. nfe_bpu has
# 1,500 ps to its ports, the bypass select 200 ps and nfe_icache 800 ps after its ports
set_input_delay -clock core_clk -max 1500 [get_ports {bpu_s0_wr_i bpu_s0_start_i* bpu_s0_pred_i*}]
set_output_delay -clock core_clk -max 800 [get_ports {fetch_f_valid_o fetch_f_start_o* fetch_pf_valid_o fetch_pf_start_o* fetch_pf_pred_o*}]

# repair read: the redirect register of nfe_ctrl drives the index straight, the entry read has
# until 800 ps and nfe_bpu 1,700 ps after the ports for the history and return-stack repair
set_input_delay -clock core_clk -max 100 [get_ports {redirect_ftq_idx_i*}]
set_output_delay -clock core_clk -max 1700 [get_ports {bpu_repair_start_o* bpu_repair_pred_o* bpu_repair_snap_o*}]
