source [file join $::env(NFE_ROOT) syn units boundary.sdc]

# fetch and prefetch bypass
set_input_delay -clock core_clk {*}$port_reference -max $arrival(fetch_valid) [get_ports {ftq_f_valid_i ftq_pf_valid_i}]
set_input_delay -clock core_clk {*}$port_reference -max $arrival(fetch_start) [get_ports {ftq_f_start_i* ftq_pf_start_i*}]
set_input_delay -clock core_clk {*}$port_reference -max $arrival(prefetch_pred) [get_ports ftq_pf_pred_i*]
set_output_delay -clock core_clk {*}$port_reference -max [expr {$clk_period - $arrival(prefetch_take)}] [get_ports ftq_pf_take_o]

# launch start to the itlb and micro-op cache matches
set_output_delay -clock core_clk {*}$port_reference -max [expr {$clk_period - $arrival(launch_start)}] [get_ports {itlb_fetch_vaddr_o* itlb_prefetch_vaddr_o* uoc_lookup_read_start_o*}]

# final end
set_input_delay -clock core_clk {*}$port_reference -max $arrival(final_end) [get_ports ftq_rd_pred_i*]

# redirect register of nfe_ctrl
set_input_delay -clock core_clk {*}$port_reference -max $arrival(redirect) [get_ports {redirect_valid_i redirect_cause_i*}]

# context of the micro-op cache match
# satp and priv come from the top-level ports at the input delay of syn/constraint.sdc
set_input_delay -clock core_clk {*}$port_reference -max $arrival(csr) [get_ports {csr_satp_i* csr_priv_i*}]
set_output_delay -clock core_clk {*}$port_reference -max [expr {$clk_period - $arrival(context)}] [get_ports {uoc_lookup_translated_o uoc_lookup_asid_o*}]

# tag stage outcome and line reports
set_output_delay -clock core_clk {*}$port_reference -max [expr {$clk_period - $arrival(tag_stage)}] [get_ports {inval_* uoc_lookup_read_o uoc_lookup_valid_o uoc_lookup_pred_o* uoc_lookup_fault_o uoc_lookup_level_o* uoc_lookup_global_page_o uoc_lookup_line_cross_o uoc_lookup_line_set_o* uoc_lookup_line_way_o*}]

# first parcel behind the head, for the straddler that nfe_align completes in the same cycle
set_output_delay -clock core_clk {*}$port_reference -max [expr {$clk_period - $arrival(tag_stage)}] [get_ports {blk_next_valid_o blk_next_parcel_o*}]
