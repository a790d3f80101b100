source [file join $::env(NFE_ROOT) syn units boundary.sdc]

# i-cache line reports
set_input_delay -clock core_clk {*}$port_reference -max $arrival(tag_stage) [get_ports inval_*]
