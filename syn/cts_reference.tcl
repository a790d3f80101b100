# port delays follow the clock tree once it exists, see syn/unit.sdc. the register with the
# median insertion delay stands for the registers of the neighbouring units
rename clock_tree_synthesis nfe_clock_tree_synthesis

proc clock_tree_synthesis {args} {
  nfe_clock_tree_synthesis {*}$args
  set_propagated_clock [all_clocks]
  estimate_parasitics -placement

  set latencies {}
  foreach pin [all_registers -clock_pins] {
    lappend latencies [list [get_full_name $pin] [get_property $pin arrival_max_rise]]
  }
  set latencies [lsort -real -index 1 $latencies]
  lassign [lindex $latencies [expr {[llength $latencies] / 2}]] ::nfe_port_reference latency
  puts "port delays taken from $::nfe_port_reference, clock arrival [format %.1f $latency] ps"

  read_sdc [file join $::env(NFE_ROOT) syn unit.sdc]
  set_propagated_clock [all_clocks]
}
