# =============================================================================
# fastroute.tcl
# Global routing capacity per layer
# =============================================================================

# The platform reserves 5 % of every layer, so global routing fills Metal2
# and Metal3 and leaves Metal4 and Metal5 almost empty, and detailed routing
# then meets the standard-cell pin access on Metal2 with thousands of
# spacing violations and shorts to repair. Lower layers keep more room for
# pin access and the long nets move up.
set_global_routing_layer_adjustment Metal2 0.50
set_global_routing_layer_adjustment Metal3 0.35
set_global_routing_layer_adjustment Metal4 0.20
set_global_routing_layer_adjustment Metal5 0.20

set_routing_layers -signal Metal2-Metal5
