source [file join $::env(NFE_ROOT) syn units boundary.sdc]

# redirect register
# the i-cache and the ftq repair read take these bits straight from the register
set_output_delay -clock core_clk {*}$port_reference -max [expr {$clk_period - $arrival(redirect)}] [get_ports {redirect_valid_o redirect_cause_o*}]
set_output_delay -clock core_clk {*}$port_reference -max [expr {$clk_period - $arrival(redirect_index)}] [get_ports redirect_ftq_idx_o*]
