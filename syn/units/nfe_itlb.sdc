source [file join $::env(NFE_ROOT) syn units boundary.sdc]

# launch start
set_input_delay -clock core_clk {*}$port_reference -max $arrival(launch_start) [get_ports {fetch_port_vaddr_i* prefetch_port_vaddr_i*}]
