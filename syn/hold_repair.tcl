# One more hold repair after the clock tree, for the units of HOLD_HOOK_UNITS in syn/config.mk
log_cmd estimate_parasitics -placement
log_cmd repair_timing -hold -hold_margin $::env(HOLD_HOOK_MARGIN) \
  -max_buffer_percent $::env(HOLD_HOOK_BUFFER_PERCENT) -verbose
log_cmd detailed_placement
check_placement -verbose
