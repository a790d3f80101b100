# credit compare of the queue: the credit leaves the queue flops and arrives within 200 ps, and
# valid must leave 1,000 ps for the entry enables, pointers and counts of the queue
set_input_delay -clock core_clk -max 200 [get_ports {stream_expect_idx_i* stream_free_i* stream_open_i}]
set_output_delay -clock core_clk -max 1000 [get_ports {stream_valid_o}]
