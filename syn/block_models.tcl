# Block timing with each unit replaced by its OpenSTA timing model. The models hold the paths from
# and to unit ports, so this times every path between units; paths inside a unit are in its own run.
set out $::env(SYNTH_OUT)
read_liberty $::env(SYNTH_CELL_LIB)
foreach lib $::env(SYNTH_MACRO_LIBS) {
  read_liberty $lib
}
foreach model $::env(SYNTH_UNIT_MODELS) {
  read_liberty $model
}
read_verilog $out/netlist.v
link_design $::env(SYNTH_TOP)
read_sdc syn/constraint.sdc
set sta_recovery_removal_checks_enabled 1

report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 -digits 3 \
  > $out/models_setup.rpt
report_checks -path_delay min -group_path_count 10 -endpoint_path_count 1 -digits 3 \
  > $out/models_hold.rpt

# SUMMARY
foreach delay {max min} name {SETUP HOLD} {
  # one path per path group comes back, in no order of slack, so the worst of them is taken
  set path {}
  foreach candidate [find_timing_paths -path_delay $delay -group_path_count 1] {
    if {$path eq "" || [get_property $candidate slack] < [get_property $path slack]} {
      set path $candidate
    }
  }
  if {$path eq ""} {
    puts "ERROR: no $name path between units"
    exit 1
  }
  puts [format "MODELS_%s slack %.3f from %s to %s" $name [get_property $path slack] \
    [get_full_name [get_property $path startpoint]] \
    [get_full_name [get_property $path endpoint]]]
}

# RESET
# The models carry the recovery and removal of every unit flop as setup and hold at rst_n, so
# the checks above time the release through each unit without wires. The unit layout runs
# assume the release reaches rst_n between port_min_delay and port_budget after the clock, so
# the arrival at every unit pin is checked against those bounds as well.
set reset_pins [get_pins -quiet */rst_n]
if {[llength $reset_pins] == 0 ||
    [llength $reset_pins] != [llength [get_cells -filter "ref_name =~ dbd_*"]]} {
  puts "ERROR: a unit without a rst_n pin"
  exit 1
}
set worst {}
foreach pin $reset_pins {
  # a path object lasts only until the next search, so its arrival is read at once
  foreach delay {max min} {
    set path [lindex [find_timing_paths -path_delay $delay -to $pin] 0]
    if {$path eq ""} {
      puts "ERROR: no reset path to [get_full_name $pin]"
      exit 1
    }
    set arrival($delay) [get_property [lindex [get_property $path points] end] arrival]
  }
  set late $arrival(max)
  set early $arrival(min)
  foreach slack [list [expr {$port_budget - $late}] [expr {$early - $port_min_delay}]] \
    check {recovery removal} {
    if {$worst eq "" || $slack < [lindex $worst 0]} {
      set worst [list $slack $check [get_full_name $pin] $early $late]
    }
  }
}
puts [format "MODELS_RESET slack %.3f %s at %s, arrival %.3f to %.3f ns" {*}$worst]
exit
