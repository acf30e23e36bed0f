# 80 MHz sample clock, the only clock of the block
set clk_period 12.5
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty -setup 0.25 [get_clocks clk]
set_clock_uncertainty -hold 0.05 [get_clocks clk]

# PORT BUDGETS
# Every port other than clk is synchronous to clk. A unit port meets another unit's flop, and
# a block port meets the surrounding line-card logic, so each side gets 30% of the period.
# The budgets are measured from the clock at one flop of the design, because the flop at the
# far end of a port sits on the same balanced clock tree. Measured from the clk port instead,
# every input would need the whole depth of the tree as hold delay once the tree is built.
# Before clock-tree synthesis the clock is ideal and the reference adds nothing.
set data_inputs [delete_from_list [all_inputs] [get_ports clk]]
set port_reference [lindex [get_pins -quiet -of_objects \
  [get_cells -quiet -filter "ref_name =~ sg13g2_df*" *] -filter "name == CLK"] 0]
set reference_option [expr {[llength $port_reference] ? [list -reference_pin $port_reference] : {}}]
set_input_delay -clock clk -max [expr {0.30 * $clk_period}] {*}$reference_option $data_inputs
set_input_delay -clock clk -min 0.20 {*}$reference_option $data_inputs
set_output_delay -clock clk -max [expr {0.30 * $clk_period}] {*}$reference_option [all_outputs]
set_output_delay -clock clk -min 0.00 {*}$reference_option [all_outputs]
set_driving_cell -lib_cell sg13g2_buf_4 -pin X $data_inputs
set_load 0.02 [all_outputs]

# SAMPLE BUFFER READ DATA
# The det sample buffer macro drives buf_rdata straight from its read port, because det_samp and
# det_acq load the word into their window and FIFO registers in the clock after the read, and a
# register between would lengthen the Gardner refill, whose loop has no spare clock. The macro
# takes 9.1 ns to its output at the slow corner, so this port splits the period between the two
# sides instead of giving each 30%: the loads get 2.0 ns and det_buf the rest. In the whole det
# unit (make synth) the macro paths end in the det_samp window registers with +2.28 ns and in
# the det_acq FIFO with +2.53 ns, before wires.
set rdata_budget 2.0
set design [expr {[info exists ::env(DESIGN_NAME)] ? $::env(DESIGN_NAME) : ""}]
if {$design eq "dbd_det_buf"} {
  set_output_delay -clock clk -max $rdata_budget {*}$reference_option [get_ports buf_rdata*]
}
if {$design in {dbd_det_samp dbd_det_acq}} {
  set_input_delay -clock clk -max [expr {$clk_period - 0.25 - $rdata_budget}] {*}$reference_option \
    [get_ports buf_rdata*]
}

# RESET
# At block level rst_n is asynchronous and goes only to the reset synchronizer, whose
# output is timed (recovery and removal) like any register, so the port itself is a false
# path. A unit receives the synchronized reset and keeps the port budget above.
if {[info exists ::env(DESIGN_NAME)] && $::env(DESIGN_NAME) eq "dbd_top"} {
  set_false_path -from [get_ports rst_n]
}
