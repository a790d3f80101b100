# boundary exceptions of nfe_itlb, budgets in ps as listed in the architecture document,
# section Memories and timing

# block start of the fetch and prefetch bypass through nfe_ftq and nfe_icache; nfe_ftq 600,
# nfe_icache 200, nfe_itlb 1,700
set_input_delay -clock core_clk -max 800 [get_ports {fetch_port_vaddr_i* prefetch_port_vaddr_i*}]
