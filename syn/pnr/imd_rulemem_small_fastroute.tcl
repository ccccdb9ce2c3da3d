# The macros block M1 to M4, so M6 is the only horizontal layer over them,
# and the bank read data that crosses the lower row between the two middle
# channels needs more of it than the platform's reserve of 0.25 leaves. M4
# and M6 therefore keep a smaller reserve, and the layers of the cell pins
# keep the platform's.
set_global_routing_layer_adjustment $::env(MIN_ROUTING_LAYER)-$::env(MAX_ROUTING_LAYER) 0.25
set_global_routing_layer_adjustment M4 0.15
set_global_routing_layer_adjustment M6 0.10

set_routing_layers -clock $::env(MIN_CLK_ROUTING_LAYER)-$::env(MAX_ROUTING_LAYER)
set_routing_layers -signal $::env(MIN_ROUTING_LAYER)-$::env(MAX_ROUTING_LAYER)
