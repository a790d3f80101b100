# abc's choice computation (&dch, &synch2) in the stock script runs for hours
# on modules with wide flop arrays behind large multiplexers, and the stock abc
# pass maps one module at a time, so every module is mapped by a script
# without choices
proc abc {args} {
  set script [expr {[lsearch -exact $args -script] + 1}]
  yosys abc {*}[lreplace $args $script $script $::env(NFE_ROOT)/syn/abc_light.script]
}

source $::env(SCRIPTS_DIR)/synth.tcl
