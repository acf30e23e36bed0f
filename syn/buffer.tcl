# Electrical repair of a synthesized unit or of the block before timing: buffer high fanout nets
# and fix slew and capacitance, as the layout flow does after placement. No wires are estimated.
set out $::env(SYNTH_OUT)
set start [clock seconds]

foreach lef $::env(SYNTH_LEFS) {
  read_lef $lef
}

read_liberty $::env(SYNTH_CELL_LIB)
foreach lib $::env(SYNTH_MACRO_LIBS) {
  read_liberty $lib
}
foreach netlist $::env(SYNTH_NETLISTS) {
  read_verilog $netlist
}
link_design $::env(SYNTH_TOP)
puts "TIME read [expr {[clock seconds] - $start}] s"
read_sdc syn/constraint.sdc
set_dont_use {sg13g2_lgcp_1 sg13g2_sighold sg13g2_slgcp_1 sg13g2_dfrbp_2}

# Ports get their own buffers first, as the layout flow does before global placement, so a
# unit input with hundreds of loads is buffered like any other net.
# Without placement the plain repair leaves nets of hundreds of loads untouched (a 514-load
# RAM read address in sch), so the gain-based buffering for unplaced designs is used.
buffer_ports
repair_design -pre_placement
puts "TIME repair [expr {[clock seconds] - $start}] s"

# AREA
# Cell outlines come from the LEF SIZE lines, so SRAM macros are counted at their full size.
set cells 0
set macros 0
set cell_area 0.0
set macro_area 0.0
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  set area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  incr cells
  if {[$master getType] eq "BLOCK"} {
    incr macros
    set macro_area [expr {$macro_area + $area}]
  } else {
    set cell_area [expr {$cell_area + $area}]
  }
}
set file [open $out/area.txt w]
puts $file [format "AREA cells %d macros %d stdcell_area_um2 %.0f macro_area_um2 %.0f" \
  $cells $macros $cell_area $macro_area]
close $file

# The block is timed here, before its netlist is written, because writing and reading back
# two million cells takes longer than the timing itself.
if {[info exists ::env(SYNTH_UNIT_INSTANCES)]} {
  source syn/timing.tcl
}
write_verilog $out/netlist_buffered.v
puts "TIME write [expr {[clock seconds] - $start}] s"
exit
