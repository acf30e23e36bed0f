# Final checks of one layout run, in the flow's environment (make run RUN_SCRIPT=...)

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
# The constraints of the checked revision replace those the run was made with.
read_sdc $::env(CHECK_SDC)
read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]
set file [open $::env(REPORTS_DIR)/6_layout_check.txt w]

# WORST SLACK PER CORNER
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set worst {}
    foreach path [find_timing_paths -path_delay $delay -scenes $corner -group_path_count 1] {
      set slack [get_property $path slack]
      if {$worst eq "" || $slack < $worst} {
        set worst $slack
      }
    }
    if {$worst eq ""} {
      puts "ERROR: no $check path at the $corner corner"
      exit 1
    }
    puts $file [format "%s_%s %.3f" $corner $check $worst]
  }
}

# NETS WITHOUT WIRES
# Power nets are made by the grid script and single-pin nets need no wire.
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[lsearch {SIGNAL CLOCK RESET} [$net getSigType]] < 0} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $file "unrouted_nets $unrouted"
close $file
