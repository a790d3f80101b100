source [file join $::env(NFE_ROOT) syn units boundary.sdc]

# credit compare
# valid leaves the queue time for its entry enables, pointers and counts
set_input_delay -clock core_clk {*}$port_reference -max $arrival(credit) [get_ports {stream_expect_idx_i* stream_free_i* stream_open_i}]
set_output_delay -clock core_clk {*}$port_reference -max [expr {$clk_period - $arrival(producer_valid)}] [get_ports stream_valid_o]
