# credit compare: the queue flops (expect_idx, free, open) reach the producer within 200 ps, the
# producer's compare and write enable take up to 1,500 ps from the flop, and valid leaves 1,000 ps
# for the entry enables, pointers and counts of the queue
set_output_delay -clock core_clk -max 2300 [get_ports {expect_idx_o* free_o* open_o}]
set_input_delay -clock core_clk -max 1500 [get_ports {dec_valid_i uoc_valid_i}]
