foreach lib $::env(NFE_LIBS) {
  read_liberty $lib
}
read_verilog $::env(NFE_NETLIST)
link_design $::env(NFE_TOP)
read_sdc $::env(NFE_SDC)

# reset drives every control flop unbuffered until placement, so its paths are
# left to the layout run, which buffers and times them
set_false_path -from [get_ports rst_i]

# a partition top holds its unit alone, so its paths are named by the unit's submodules
set level [expr {[string match *_part $::env(NFE_TOP)] ? 1 : 0}]

# instance of a pin at that level, else the first name of its path, a unit or port
proc unit_of {pin} {
  set name [string trimleft [get_full_name $pin] "\\"]
  set path [split $name "/"]
  if {[llength $path] > $::level + 2} {
    return [lindex $path $::level]
  }
  return [lindex [split $name "/."] 0]
}

# endpoint groups, so that register paths are listed apart from the port paths; macros and
# anything else stay in the group of the clock
set inputs [delete_from_list [all_inputs] [get_ports {clk_i rst_i}]]
group_path -name reg2reg -from [all_registers] -to [all_registers]
group_path -name in2reg -from $inputs -to [all_registers]
group_path -name reg2out -from [all_registers] -to [all_outputs]
group_path -name in2out -from $inputs -to [all_outputs]

set report [open $::env(NFE_TIMING) w]
set groups {reg2reg in2reg reg2out in2out}
foreach clock [all_clocks] {
  lappend groups [get_name $clock]
}
foreach group $groups {
  foreach path [find_timing_paths -path_delay max -path_group $group -group_path_count 20 \
    -endpoint_path_count 1 -sort_by_slack] {
    set units {}
    foreach point [get_property $path points] {
      set unit [unit_of [get_property $point pin]]
      if {[lindex $units end] ne $unit} {
        lappend units $unit
      }
    }
    puts $report [format "path %s %.1f %s %s %s" $group [get_property $path slack] \
      [get_full_name [get_property $path startpoint]] \
      [get_full_name [get_property $path endpoint]] [join $units ","]]
  }
}
close $report
