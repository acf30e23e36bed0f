# Slow-corner setup and hold of a synthesized unit or of the block, with one summary line each
# for the worst setup and hold path, and for the block the worst paths ending in each unit.
set top $::env(SYNTH_TOP)
set out $::env(SYNTH_OUT)

read_liberty $::env(SYNTH_CELL_LIB)
foreach lib $::env(SYNTH_MACRO_LIBS) {
  read_liberty $lib
}
read_verilog $out/netlist_buffered.v
link_design $top
read_sdc syn/constraint.sdc

# Resets are still unbuffered nets of high fanout before placement, so recovery and removal
# are left to the layout run and only data pins are timed here.
set sta_recovery_removal_checks_enabled 0

# UNIT GROUPS
# The block netlist is flat, with unit instance names kept as prefixes (u_det/...). Each unit
# gets a path group of every cell inside it, so the worst path ending in that unit is reported
# apart from the rest.
set instances {}
if {[info exists ::env(SYNTH_UNIT_INSTANCES)]} {
  set instances $::env(SYNTH_UNIT_INSTANCES)
}
foreach instance $instances {
  set cells [get_cells "$instance\\/*"]
  if {[llength $cells] == 0} {
    puts "ERROR: no cells in $instance"
    exit 1
  }
  group_path -name $instance -to $cells
}

report_checks -path_delay max -group_path_count 5 -fields {fanout cap slew} -digits 3 \
  > $out/setup.rpt
report_checks -path_delay min -group_path_count 5 -digits 3 > $out/hold.rpt
report_tns > $out/tns.rpt
report_wns >> $out/tns.rpt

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
}
exit
