# core clock of 400 MHz; ASAP7 units are picoseconds
set clk_period 2500
create_clock -name core_clk -period $clk_period [get_ports clk_i]

set inputs [delete_from_list [all_inputs] [get_ports clk_i]]

# the port delays count from the clock at the unit's clock port until the clock tree is built.
# after that, syn/cts_reference.tcl names one of the unit's own register clock pins and reads
# this file again, and the delays count from the clock at that pin, because the registers of the
# neighbouring units that drive and take the ports hang off the same balanced tree
set port_reference {}
if {[info exists ::nfe_port_reference]} {
  set port_reference [list -reference_pin [get_pins $::nfe_port_reference]]
}

# a signal between units has 40% of the cycle in the unit that drives it and 60% in the unit
# that receives it, so a path from an input port straight to an output port always fails
set_input_delay -clock core_clk {*}$port_reference -max [expr {0.40 * $clk_period}] $inputs
set_input_delay -clock core_clk {*}$port_reference -min 50 $inputs
set_output_delay -clock core_clk {*}$port_reference -max [expr {0.60 * $clk_period}] [all_outputs]
set_output_delay -clock core_clk {*}$port_reference -min 50 [all_outputs]

# boundary exceptions of a unit, in syn/units/<module>.sdc, which set the delays of its named
# ports from the arrival times of syn/units/boundary.sdc
set exceptions [file join $::env(NFE_ROOT) syn units [regsub {_part$} [current_design] ""].sdc]
if {[file exists $exceptions]} {
  source $exceptions
}
