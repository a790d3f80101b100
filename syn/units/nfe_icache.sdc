# boundary exceptions of nfe_icache, budgets in ps as listed in the architecture document,
# section Memories and timing

# final end: the BTB read in s1 of nfe_bpu, bypassed to the tag stage by the nfe_ftq read port;
# nfe_bpu and nfe_ftq 1,600, nfe_icache 900
set_input_delay -clock core_clk -max 1600 [get_ports ftq_rd_pred_i*]

# fetch and prefetch bypass of the block start to the ITLB match; nfe_ftq 600, nfe_icache 200,
# nfe_itlb 1,700
set_input_delay -clock core_clk -max 600 [get_ports {ftq_f_start_i* ftq_pf_start_i*}]
set_output_delay -clock core_clk -max 1700 [get_ports {itlb_fetch_vaddr_o* itlb_prefetch_vaddr_o*}]

# prefetch take, which needs the line count of the bypassed block; nfe_bpu and nfe_ftq 1,000,
# nfe_icache 400, nfe_ftq 1,100
set_input_delay -clock core_clk -max 1000 [get_ports ftq_pf_pred_i*]
set_output_delay -clock core_clk -max 1100 [get_ports ftq_pf_take_o]

# redirect register of nfe_ctrl to blk.valid, uoc_lookup.valid, the FENCE.I report and the
# prefetch take; nfe_ctrl 200, nfe_icache 800
set_input_delay -clock core_clk -max 200 [get_ports {redirect_valid_i redirect_cause_i*}]

# ITLB answer, fill install, final end and CSR inputs to the line reports and the micro-op cache
# lookup of the tag stage; nfe_itlb 1,000 and nfe_icache 950, nfe_icache 1,950 from the fill
# buffers, nfe_bpu and nfe_ftq 1,600 and nfe_icache 350; nfe_uoc 550
set_input_delay -clock core_clk -max 200 [get_ports csr_*]
set_output_delay -clock core_clk -max 550 [get_ports {inval_* uoc_lookup_*}]
