# Global routing layers of a unit with hard blocks

# Derate M6 and M7 less than the platform's 25%. Over a block they are the
# only free layers and carry no cell pins, and M6 over mrm_corr_lanes
# overflowed at 25%.
set_global_routing_layer_adjustment $::env(MIN_ROUTING_LAYER)-M5 0.25
set_global_routing_layer_adjustment M6-$::env(MAX_ROUTING_LAYER) 0.05
set_routing_layers -clock $::env(MIN_CLK_ROUTING_LAYER)-$::env(MAX_ROUTING_LAYER)
set_routing_layers -signal $::env(MIN_ROUTING_LAYER)-$::env(MAX_ROUTING_LAYER)
