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
set port_budget [expr {0.30 * $clk_period}]
set port_min_delay 0.20
set data_inputs [delete_from_list [all_inputs] [get_ports clk]]
set port_reference [lindex [get_pins -quiet -of_objects \
  [get_cells -quiet -filter "ref_name =~ sg13g2_df*" *] -filter "name == CLK"] 0]
set reference_option [expr {[llength $port_reference] ? [list -reference_pin $port_reference] : {}}]
set_input_delay -clock clk -max $port_budget {*}$reference_option $data_inputs
set_input_delay -clock clk -min $port_min_delay {*}$reference_option $data_inputs
set_output_delay -clock clk -max $port_budget {*}$reference_option [all_outputs]
set_output_delay -clock clk -min 0.00 {*}$reference_option [all_outputs]
set_driving_cell -lib_cell sg13g2_buf_4 -pin X $data_inputs
set_load 0.02 [all_outputs]

# PORTS WITH LOGIC ON BOTH SIDES
# The 30% budget holds only where a flop sits at one end of the port. Where logic drives a unit
# output and logic also follows it before the first flop, the two units split the period less
# the clock uncertainty (12.25 ns) by the output delay here and the input delay at the far end,
# so each layout run bounds its own share. make synth fails a unit output driven through logic
# that is not listed here.
set design [expr {[info exists ::env(DESIGN_NAME)] ? $::env(DESIGN_NAME) : ""}]
set budget_outputs {}
proc port_budget {designs direction delay ports} {
  global design reference_option budget_outputs
  if {$design ni $designs} {
    return
  }
  foreach name $ports {
    set matched [get_ports -quiet $name*]
    if {[llength $matched] == 0} {
      error "no port $name in $design"
    }
    set_${direction}_delay -clock clk -max $delay {*}$reference_option $matched
    if {$direction eq "output"} {
      lappend budget_outputs $name
    }
  }
}

# The det sample buffer macro drives buf_rdata straight from its read port, because det_samp and
# det_acq load the word into their window and FIFO registers in the clock after the read, and a
# register between would lengthen the Gardner refill, whose loop has no spare clock. The macro
# takes 9.1 ns to its output at the slow corner, so the loads get 2.0 ns.
port_budget dbd_det_buf output 2.00 buf_rdata
port_budget {dbd_det_samp dbd_det_acq} input 10.25 buf_rdata

# hdr_code_pend comes from the pending counts of hdr and from the pass decision on ldpc_dir in
# the same clock, and it feeds the locked term of the ldpc directory. hdr gets 7.5 ns, of which
# ldpc_dir (a flop output) keeps its 30%.
port_budget dbd_hdr output 4.75 hdr_code_pend
port_budget dbd_ldpc input 7.50 hdr_code_pend

# Outputs behind a few gates that the far end decodes before a flop: the driver keeps 30% and the
# load gets the rest.
port_budget dbd_hdr output 8.50 hdr_adm_valid
port_budget dbd_sch output 8.50 sch_vno_idle
port_budget {dbd_dmp dbd_dmp_stage} output 8.50 {dmp_wr_req dmp_wr_desc dmp_wr_word dmp_wr_data}

# The sch port arbiter turns the requests into grants in the same clock, and every grantee uses
# its grant before a flop, so the period is shared three ways: 3.75 ns to the request, 3.5 ns in
# the arbiter and 5.0 ns in the grantee.
port_budget dbd_ldpc output 8.50 {ldpc_wr_req ldpc_rd_req}
port_budget dbd_out output 8.50 out_rd_req
port_budget dbd_sch output 5.00 {sch_dmp_gnt sch_ldpc_wgnt sch_ldpc_rgnt sch_out_gnt}
port_budget dbd_ldpc input 7.25 {sch_ldpc_wgnt sch_ldpc_rgnt}
port_budget dbd_out input 7.25 sch_out_gnt
port_budget {dbd_dmp dbd_dmp_stage} input 7.25 sch_dmp_gnt

# RESET
# At block level rst_n is asynchronous and goes only to the reset synchronizer, so the port
# itself is a false path. A unit receives the synchronized reset on its own rst_n port, and
# the release of every flop is timed (recovery and removal) from that port with the budget
# above. The block times the synchronizer output to the unit ports against the same budget.
if {$design eq "dbd_top"} {
  set_false_path -from [get_ports rst_n]
}
