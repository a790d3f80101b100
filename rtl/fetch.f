rtl/fetch/nfe_pmp.sv
rtl/fetch/nfe_itlb.sv
rtl/fetch/nfe_icache_tags.sv
rtl/fetch/nfe_icache_fill.sv
rtl/fetch/nfe_icache_prefetch_take.sv
rtl/fetch/nfe_icache_prefetch.sv
rtl/fetch/nfe_icache_miss.sv
rtl/fetch/nfe_icache_match.sv
rtl/fetch/nfe_icache_port.sv
rtl/fetch/nfe_icache.sv
