# ============================================================================
# fastroute.tcl : global routing layers and capacity
# ============================================================================
# The cell pins and the followpin rails are on Metal1, and Metal1 carries no
# signal wire, so every pin is reached by a via to Metal2. Global routing sees
# none of those pin-access stubs: at the platform's 5 % track reduction it put
# nearly all wire on Metal2 and Metal3 and almost none on Metal4 and Metal5, and
# detailed routing of nvu_acq and nvu_rfe began with 27,000 to 36,000 Metal2
# spacing and short violations. The reductions below leave Metal2 half its
# tracks for wires and move the long wires up.
set_global_routing_layer_adjustment Metal2 0.50
set_global_routing_layer_adjustment Metal3 0.30
set_global_routing_layer_adjustment Metal4 0.10
set_global_routing_layer_adjustment Metal5 0.10

set_routing_layers -signal $::env(MIN_ROUTING_LAYER)-$::env(MAX_ROUTING_LAYER)
