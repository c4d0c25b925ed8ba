# =============================================================================
# fastroute.tcl  Global routing layers with reserved capacity
# =============================================================================

# The platform script leaves 5 % of each layer free, which let global routing
# pass on cq_uf where detailed routing then failed, so 15 % is kept here.
set_global_routing_layer_adjustment $::env(MIN_ROUTING_LAYER)-$::env(MAX_ROUTING_LAYER) 0.15
set_routing_layers -signal $::env(MIN_ROUTING_LAYER)-$::env(MAX_ROUTING_LAYER)
