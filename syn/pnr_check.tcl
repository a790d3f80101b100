# a layout passes with every signal net routed, no violation left by the detailed router and no
# negative setup or hold slack at either corner, timed on the extracted parasitics
set results $::env(NFE_RESULTS)
set failures 0

proc verdict {passed check text} {
  puts [format "%s %s %s: %s" [expr {$passed ? "PASS" : "FAIL"}] $::env(NFE_UNIT) $check $text]
  if {!$passed} {
    incr ::failures
  }
}

foreach file {6_final.odb 6_final.sdc 6_final.spef} {
  if {![file exists [file join $results $file]]} {
    verdict 0 layout "no $file, the flow did not finish"
    exit 1
  }
}

define_corners WC BC
foreach corner {WC BC} {
  foreach lib $::env(NFE_LIBS_$corner) {
    read_liberty -corner $corner $lib
  }
}
read_db [file join $results 6_final.odb]
read_sdc [file join $results 6_final.sdc]
read_spef [file join $results 6_final.spef]
set_propagated_clock [all_clocks]

# routing
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] ni {SIGNAL CLOCK RESET}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
verdict [expr {$unrouted == 0}] routing "$unrouted signal nets without a wire"

# the detailed router's own count after its last iteration
set route_log [file join $::env(NFE_LOGS) 5_2_route.log]
set violations ""
if {[file exists $route_log]} {
  set log [open $route_log]
  foreach line [split [read $log] "\n"] {
    if {[regexp {Number of violations = ([0-9]+)} $line -> count]} {
      set violations $count
    }
  }
  close $log
}
if {$violations eq ""} {
  verdict 0 drc "no violation count in $route_log"
} else {
  verdict [expr {$violations == 0}] drc "$violations violations after detailed routing"
}

# timing
foreach corner {WC BC} {
  set setup [sta::worst_slack -max -corner $corner]
  set hold [sta::worst_slack -min -corner $corner]
  verdict [expr {$setup >= 0}] "setup $corner" [format "worst slack %.1f ps" $setup]
  verdict [expr {$hold >= 0}] "hold $corner" [format "worst slack %.1f ps" $hold]
}
# the reset input gates some valid outputs in the same cycle, so the worst path that leaves
# another startpoint is given as well
group_path -name reset -from [get_ports rst_i]
foreach corner {WC BC} {
  set path [find_timing_paths -path_delay max -corner $corner -path_group core_clk]
  if {$path ne ""} {
    puts [format "%s setup %s without rst_i: worst slack %.1f ps, %s to %s" $::env(NFE_UNIT) $corner \
      [get_property $path slack] [get_full_name [get_property $path startpoint]] \
      [get_full_name [get_property $path endpoint]]]
  }
}
report_checks -path_delay max -corner WC -fields {fanout} -digits 1
report_checks -path_delay max -corner WC -path_group core_clk -fields {fanout} -digits 1
report_checks -path_delay min -corner BC -digits 1

set cells 0
foreach inst [[ord::get_db_block] getInsts] {
  if {![[$inst getMaster] isFiller] && [[$inst getMaster] getType] ni {CORE_WELLTAP ENDCAP}} {
    incr cells
  }
}
set core [[[ord::get_db_block] getCoreArea] dx]
set core_height [[[ord::get_db_block] getCoreArea] dy]
puts [format "%s layout: %d cells, core %.1f by %.1f um" $::env(NFE_UNIT) $cells \
  [ord::dbu_to_microns $core] [ord::dbu_to_microns $core_height]]

exit [expr {$failures > 0}]
