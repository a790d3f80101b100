source [file join $::env(NFE_ROOT) syn units boundary.sdc]

# s0 block through the fetch and prefetch bypass
set_input_delay -clock core_clk {*}$port_reference -max $arrival(s0_write) [get_ports bpu_s0_wr_i]
set_input_delay -clock core_clk {*}$port_reference -max $arrival(s0_start) [get_ports bpu_s0_start_i*]
set_input_delay -clock core_clk {*}$port_reference -max $arrival(s0_pred) [get_ports bpu_s0_pred_i*]
set_output_delay -clock core_clk {*}$port_reference -max [expr {$clk_period - $arrival(fetch_valid)}] [get_ports {fetch_f_valid_o fetch_pf_valid_o}]
set_output_delay -clock core_clk {*}$port_reference -max [expr {$clk_period - $arrival(fetch_start)}] [get_ports {fetch_f_start_o* fetch_pf_start_o*}]
set_output_delay -clock core_clk {*}$port_reference -max [expr {$clk_period - $arrival(prefetch_pred)}] [get_ports fetch_pf_pred_o*]

# prefetch take
set_input_delay -clock core_clk {*}$port_reference -max $arrival(prefetch_take) [get_ports fetch_pf_take_i]

# final end through the s1 rewrite bypass of the i-cache read port
set_output_delay -clock core_clk {*}$port_reference -max [expr {$clk_period - $arrival(final_end)}] [get_ports rd_icache_pred_o*]

# repair read
# the redirect register of nfe_ctrl drives the index straight
set_input_delay -clock core_clk {*}$port_reference -max $arrival(redirect_index) [get_ports redirect_ftq_idx_i*]
set_output_delay -clock core_clk {*}$port_reference -max [expr {$clk_period - $arrival(repair)}] [get_ports {bpu_repair_start_o* bpu_repair_pred_o* bpu_repair_snap_o*}]
