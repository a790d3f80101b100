source [file join $::env(NFE_ROOT) syn units boundary.sdc]

# i-cache line reports and the lookup read, which nfe_uoc passes on unchanged
set_input_delay -clock core_clk {*}$port_reference -max $arrival(tag_stage) [get_ports {inval_* lk_read_i}]
