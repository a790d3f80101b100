# core clock of 400 MHz; ASAP7 units are picoseconds
set clk_period 2500
create_clock -name core_clk -period $clk_period [get_ports clk_i]

set inputs [delete_from_list [all_inputs] [get_ports clk_i]]

# ports meet neighbors that use part of the cycle themselves
set_input_delay -clock core_clk -max [expr {0.40 * $clk_period}] $inputs
set_input_delay -clock core_clk -min 50 $inputs
set_output_delay -clock core_clk -max [expr {0.40 * $clk_period}] [all_outputs]
set_output_delay -clock core_clk -min 50 [all_outputs]
