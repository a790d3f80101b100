# abc's choice computation (&dch, &synch2) runs for hours on the modules in
# NFE_ABC_LIGHT, whose wide flop arrays are read through large multiplexers, so
# those are mapped by a script without choices and every other module by the
# stock one
proc abc {args} {
  set script [expr {[lsearch -exact $args -script] + 1}]
  set light {}
  set rest {*}
  foreach module $::env(NFE_ABC_LIGHT) {
    lappend light "$module\$*"
    lappend rest "$module\$*" %d
  }
  yosys abc {*}$args {*}$rest
  yosys abc {*}[lreplace $args $script $script $::env(NFE_ROOT)/syn/abc_light.script] {*}$light
}

source $::env(SCRIPTS_DIR)/synth.tcl
