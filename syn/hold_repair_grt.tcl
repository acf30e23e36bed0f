# One more hold repair on global-route wires, for the units of HOLD_GRT_UNITS in syn/config.mk

# The global-route estimate puts the register clock tree of these units later, against the macro
# clock tree, than the routed wires do, so their SRAM macro inputs pass hold here and miss it after
# detailed routing. The repair runs under HOLD_GRT_MACRO_UNCERTAINTY of extra hold
# uncertainty at the macro clock pins, which is removed again so the written constraints stay those
# of constraint.sdc.
log_cmd estimate_parasitics -global_routing
set macro_clock_pins [get_pins -quiet -of_objects \
  [get_cells -hierarchical -filter "ref_name =~ RM_IHPSG13*"] -filter "name =~ *_CLK"]
if { [llength $macro_clock_pins] == 0 } {
  error "HOLD_GRT_UNITS names a unit without an SRAM macro clock pin"
}
puts "hold hook after global route: uncertainty $::env(HOLD_GRT_MACRO_UNCERTAINTY) ns on [llength $macro_clock_pins] macro clock pins"
set_clock_uncertainty -hold $::env(HOLD_GRT_MACRO_UNCERTAINTY) $macro_clock_pins

log_cmd global_route -start_incremental
log_cmd repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) \
  -max_buffer_percent $::env(HOLD_HOOK_BUFFER_PERCENT) -verbose
unset_clock_uncertainty -hold $macro_clock_pins
log_cmd detailed_placement
check_placement -verbose
log_cmd global_route -end_incremental \
  -congestion_report_file $::env(REPORTS_DIR)/congestion_post_hold_hook.rpt
log_cmd estimate_parasitics -global_routing
write_guides $::env(RESULTS_DIR)/route.guide
