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
set sta_recovery_removal_checks_enabled 0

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
exit
