# Slow-corner setup and hold of a unit or of the block, with one summary line each for the
# worst setup and hold path, and for the block the worst paths ending in each unit.
set out $::env(SYNTH_OUT)
set timing_start [clock seconds]

# The reset nets are buffered by repair_design like any other net, so the release of every
# flop is timed (recovery and removal) from the rst_n port of a unit or the synchronizer flop
# of the block.
set sta_recovery_removal_checks_enabled 1

# UNIT GROUPS
# The block netlist is flat, with the unit instance names kept as prefixes (u_det/...). Each
# unit gets a path group of every cell inside it, so the worst path ending in that unit is
# reported apart from the rest. Cells are sorted by name, because name patterns treat the
# divider inside a flat name differently in OpenROAD and OpenSTA.
set instances {}
if {[info exists ::env(SYNTH_UNIT_INSTANCES)]} {
  set instances $::env(SYNTH_UNIT_INSTANCES)
}
if {[llength $instances] > 0} {
  foreach instance $instances {
    set unit_cells($instance) {}
  }
  foreach cell [get_cells *] {
    set prefix [lindex [split [string map {\\ {}} [get_full_name $cell]] /] 0]
    if {[info exists unit_cells($prefix)]} {
      lappend unit_cells($prefix) $cell
    }
  }
  foreach instance $instances {
    if {[llength $unit_cells($instance)] == 0} {
      puts "ERROR: no cells in $instance"
      exit 1
    }
    group_path -name $instance -to $unit_cells($instance)
  }
  array unset unit_cells
}

report_checks -path_delay max -group_path_count 5 -fields {fanout cap slew} -digits 3 \
  > $out/setup.rpt
report_checks -path_delay min -group_path_count 5 -digits 3 > $out/hold.rpt
report_tns > $out/tns.rpt
report_wns >> $out/tns.rpt
puts "TIME reports [expr {[clock seconds] - $timing_start}] s"

# Worst paths of the block, one per endpoint, for the list of failing paths
if {[llength $instances] > 0} {
  report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 -format end \
    > $out/setup_endpoints.rpt
  report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 -digits 3 \
    > $out/setup_worst.rpt
}

# SUMMARY
# Path objects last only until the next search, so each one is reduced to text at once.
proc worst_path {delay args} {
  set worst {}
  foreach path [find_timing_paths -path_delay $delay -group_path_count 1 {*}$args] {
    if {$worst eq "" || [get_property $path slack] < [get_property $worst slack]} {
      set worst $path
    }
  }
  if {$worst eq ""} {
    return {}
  }
  set depth 0
  foreach pin [[$worst path] pins] {
    if {![$pin is_top_level_port] && [get_property $pin direction] eq "output"} {
      incr depth
    }
  }
  return [format "%.3f from %s to %s depth %d" [get_property $worst slack] \
    [get_full_name [get_property $worst startpoint]] \
    [get_full_name [get_property $worst endpoint]] $depth]
}

# OUTPUTS THROUGH LOGIC
# An output of a unit driven through logic must have a budget of its own in constraint.sdc,
# because the 30% budget at the far end assumes a flop on this side of the port.
if {[llength $instances] == 0} {
  set unbudgeted {}
  foreach port [all_outputs] {
    set name [regsub {\[[0-9]+\]$} [get_full_name $port] {}]
    if {$name in $budget_outputs || $name in $unbudgeted} {
      continue
    }
    foreach cell [get_fanin -to $port -only_cells] {
      if {[get_full_name $cell] ne "" && ![regexp {^(sg13g2_(buf|inv|df|tie)|RM_)} [get_property $cell ref_name]]} {
        lappend unbudgeted $name
        break
      }
    }
  }
  puts "PORTS outputs through logic without a budget: [expr {[llength $unbudgeted] ? $unbudgeted : "none"}]"
}

set setup [worst_path max]
set hold [worst_path min]
if {$setup eq "" || $hold eq ""} {
  puts "ERROR: no constrained path"
  exit 1
}
puts "SETUP setup_slack $setup"
puts "HOLD hold_slack $hold"

# Worst setup and hold per unit of the block
if {[llength $instances] > 0} {
  set lines {}
  foreach instance $instances {
    set setup [worst_path max -path_group $instance]
    set hold [worst_path min -path_group $instance]
    if {$setup eq "" || $hold eq ""} {
      puts "ERROR: no path ends in $instance"
      exit 1
    }
    lappend lines "top $instance setup_slack $setup hold_slack [lindex $hold 0]"
  }
  set file [open $out/units.txt w]
  puts $file [join $lines "\n"]
  close $file

  # Worst failing setup paths of the block over all groups, one per endpoint
  set failing {}
  foreach path [find_timing_paths -path_delay max -group_path_count 10 -endpoint_path_count 1 \
                  -slack_max 0] {
    lappend failing [list [get_property $path slack] \
      [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]]
  }
  set file [open $out/failing.txt w]
  foreach path [lrange [lsort -real -index 0 $failing] 0 9] {
    puts $file [format "%.3f %s %s" {*}$path]
  }
  close $file
}
