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

exit
