# core clock of 400 MHz; ASAP7 units are picoseconds
set clk_period 2500
create_clock -name core_clk -period $clk_period [get_ports clk_i]

set inputs [delete_from_list [all_inputs] [get_ports clk_i]]

# a signal between units has 40% of the cycle in the unit that drives it and 60% in the unit
# that receives it, so a path from an input port straight to an output port always fails
set_input_delay -clock core_clk -max [expr {0.40 * $clk_period}] $inputs
set_input_delay -clock core_clk -min 50 $inputs
set_output_delay -clock core_clk -max [expr {0.60 * $clk_period}] [all_outputs]
set_output_delay -clock core_clk -min 50 [all_outputs]

# boundary exceptions of a unit, in syn/units/<module>.sdc, which set the delays of its named
# ports from the arrival times of syn/units/boundary.sdc
set exceptions [file join $::env(NFE_ROOT) syn units [regsub {_part$} [current_design] ""].sdc]
if {[file exists $exceptions]} {
  source $exceptions
}
