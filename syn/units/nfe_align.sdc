source [file join $::env(NFE_ROOT) syn units boundary.sdc]

# i-cache lookup
set_input_delay -clock core_clk {*}$port_reference -max $arrival(launch_start) [get_ports lookup_read_start_i*]
set_input_delay -clock core_clk {*}$port_reference -max $arrival(context) [get_ports {lookup_translated_i lookup_asid_i*}]
set_input_delay -clock core_clk {*}$port_reference -max $arrival(tag_stage) [get_ports {lookup_read_i lookup_valid_i lookup_pred_i* lookup_fault_i lookup_level_i* lookup_global_page_i lookup_line_cross_i lookup_line_set_i* lookup_line_way_i*}]

# first parcel of the next block from the i-cache tag stage, to the straddler group and its state
set_input_delay -clock core_clk {*}$port_reference -max $arrival(tag_stage) [get_ports {blk_next_valid_i blk_next_parcel_i*}]
