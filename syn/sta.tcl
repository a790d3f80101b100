foreach lib $::env(NFE_LIBS) {
  read_liberty $lib
}
read_verilog $::env(NFE_NETLIST)
link_design nfe_top
read_sdc $::env(NFE_SDC)

# reset drives every control flop unbuffered until placement, so its paths are
# left to the layout run, which buffers and times them
set_false_path -from [get_ports rst_i]

# first name of a pin path, the top-level unit or port
proc unit_of {pin} {
  set name [string trimleft [get_full_name $pin] "\\"]
  return [lindex [split $name "/."] 0]
}

set report [open $::env(NFE_TIMING) w]
foreach path [find_timing_paths -path_delay max -group_path_count 20 -endpoint_path_count 1 -sort_by_slack] {
  set units {}
  foreach point [get_property $path points] {
    set unit [unit_of [get_property $point pin]]
    if {[lindex $units end] ne $unit} {
      lappend units $unit
    }
  }
  puts $report [format "path %.1f %s %s %s" [get_property $path slack] \
    [get_full_name [get_property $path startpoint]] \
    [get_full_name [get_property $path endpoint]] [join $units ","]]
}
close $report
