set top $::env(SYNTH_TOP)
set out $::env(SYNTH_OUT)
set start [clock seconds]

read_liberty $::env(SYNTH_CELL_LIB)
foreach lib $::env(SYNTH_MACRO_LIBS) {
  read_liberty $lib
}
read_verilog $out/netlist_buffered.v
link_design $top
read_sdc syn/constraint.sdc
puts "TIME read [expr {[clock seconds] - $start}] s"
source syn/timing.tcl

# Timing model of the unit at its ports, for timing the block without its full netlists
write_timing_model -library_name ${top}_model -cell_name $top $out/model.lib
puts "TIME model [expr {[clock seconds] - $start}] s"

exit
