# One more hold repair after the clock tree, for the units of HOLD_HOOK_UNITS in syn/config.mk
log_cmd estimate_parasitics -placement

# Paths into the SRAM macros cross from the register clock tree to the macro clock tree, and the
# placement estimate of the two trees can be off by 0.4 ns against the routed wires. Units with
# HOLD_HOOK_MACRO_UNCERTAINTY repair those paths under a larger hold uncertainty at the macro
# clock pins, which is removed again so the written constraints stay those of constraint.sdc.
# HOLD_HOOK_MACRO_CELLS narrows this to the macros named by its patterns.
set macro_clock_pins {}
if { [env_var_exists_and_non_empty HOLD_HOOK_MACRO_UNCERTAINTY] } {
  set macro_cells [get_cells -hierarchical -filter "ref_name =~ RM_IHPSG13*"]
  if { [env_var_exists_and_non_empty HOLD_HOOK_MACRO_CELLS] } {
    set named {}
    foreach cell $macro_cells {
      foreach pattern $::env(HOLD_HOOK_MACRO_CELLS) {
        if { [string match $pattern [get_full_name $cell]] } {
          lappend named $cell
          break
        }
      }
    }
    set macro_cells $named
  }
  set macro_clock_pins [get_pins -quiet -of_objects $macro_cells -filter "name =~ *_CLK"]
  if { [llength $macro_clock_pins] == 0 } {
    error "HOLD_HOOK_MACRO_UNCERTAINTY is set and the design has no SRAM macro clock pin"
  }
  puts "hold hook: uncertainty $::env(HOLD_HOOK_MACRO_UNCERTAINTY) ns on [llength $macro_clock_pins] macro clock pins"
  set_clock_uncertainty -hold $::env(HOLD_HOOK_MACRO_UNCERTAINTY) $macro_clock_pins
}

log_cmd repair_timing -hold -hold_margin $::env(HOLD_HOOK_MARGIN) \
  -max_buffer_percent $::env(HOLD_HOOK_BUFFER_PERCENT) -verbose

if { [llength $macro_clock_pins] > 0 } {
  unset_clock_uncertainty -hold $macro_clock_pins
}
log_cmd detailed_placement
check_placement -verbose
