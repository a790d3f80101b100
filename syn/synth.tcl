# abc's choice computation (&dch, &synch2) runs for hours on nfe_icache, whose flop
# tag array is read by five set multiplexers, so that module is mapped by a script
# without choices and every other module by the stock one
proc abc {args} {
  set script [expr {[lsearch -exact $args -script] + 1}]
  yosys abc {*}$args * {nfe_icache$*} %d
  yosys abc {*}[lreplace $args $script $script $::env(NFE_ROOT)/syn/abc_icache.script] {nfe_icache$*}
}

source $::env(SCRIPTS_DIR)/synth.tcl
