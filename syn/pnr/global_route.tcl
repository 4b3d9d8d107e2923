# The incremental reroute after the global route repair aborted with
# GRT-0183 (heap underflow in 3D maze routing) at the platform adjustment of
# 0.05. At 0.10 the same netlist routes, and no layer overflows at either.
set_global_routing_layer_adjustment Metal2-Metal5 0.10
