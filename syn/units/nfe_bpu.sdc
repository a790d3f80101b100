source [file join $::env(NFE_ROOT) syn units boundary.sdc]

# s0 block to the ftq bypass
# the s1 override gates the s0 write, so the write leaves late. the start comes straight from the
# s0 register and the prediction from the micro-btb, the successor hint or the sequential end
set_output_delay -clock core_clk {*}$port_reference -max [expr {$clk_period - $arrival(s0_write)}] [get_ports ftq_s0_wr_o]
set_output_delay -clock core_clk {*}$port_reference -max [expr {$clk_period - $arrival(s0_start)}] [get_ports ftq_s0_start_o*]
set_output_delay -clock core_clk {*}$port_reference -max [expr {$clk_period - $arrival(s0_pred)}] [get_ports ftq_s0_pred_o*]

# repair read
set_input_delay -clock core_clk {*}$port_reference -max $arrival(repair) [get_ports {ftq_repair_start_i* ftq_repair_pred_i* ftq_repair_snap_i*}]
