source [file join $::env(NFE_ROOT) syn units boundary.sdc]

# credit compare
# the credit leaves the queue registers, and the producers' valids leave time for the entry
# enables, pointers and counts
set_output_delay -clock core_clk {*}$port_reference -max [expr {$clk_period - $arrival(credit)}] [get_ports {expect_idx_o* free_o* open_o}]
set_input_delay -clock core_clk {*}$port_reference -max $arrival(producer_valid) [get_ports {dec_valid_i uoc_valid_i}]
