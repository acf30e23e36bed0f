# Global routing layers and capacity
# The platform keeps 95% of every layer for signals, and the detailed router then met thousands of
# Metal2 spacing faults around the cell pins. Metal2 keeps 70% and the upper layers 80%, so the
# global routes spread onto Metal4 and Metal5, which the platform setting left almost empty.
# A unit can keep more of the upper layers by GRT_UPPER_ADJUSTMENT in syn/config.mk.
set_global_routing_layer_adjustment Metal2 0.30
set upper_adjustment [expr {[info exists ::env(GRT_UPPER_ADJUSTMENT)] ? $::env(GRT_UPPER_ADJUSTMENT) : 0.20}]
set_global_routing_layer_adjustment Metal3-$::env(MAX_ROUTING_LAYER) $upper_adjustment

set_routing_layers -signal $::env(MIN_ROUTING_LAYER)-$::env(MAX_ROUTING_LAYER)
