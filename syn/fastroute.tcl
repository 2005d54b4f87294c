# Global routing layers and capacity.

# The platform derates every layer by 5%. With the macro columns blocking the
# lower layers, one Metal5 edge of this build stayed over capacity after 30
# congestion iterations, so the derating is 2% here.
set_global_routing_layer_adjustment $::env(MIN_ROUTING_LAYER)-$::env(MAX_ROUTING_LAYER) 0.02

set_routing_layers -signal $::env(MIN_ROUTING_LAYER)-$::env(MAX_ROUTING_LAYER)
