# The incremental reroute after the global route repair aborted with
# GRT-0183 (heap underflow in 3D maze routing) at the platform adjustment of
# 0.05. At 0.10 the same netlist routes, and no layer overflows at either.
set_global_routing_layer_adjustment Metal2-Metal5 0.10

# HOLD MARGIN AT THE MACRO CLOCK PINS
# In the commit buffer's earlier layout a beat RAM address path that the
# repair here left at its 0.2 ns margin ended at -0.006 ns after the detailed
# route, and paths into the macros (large hold times, clock pins on their own
# branch of delay buffers) are the ones nearest to their margin at this step.
# The repair here therefore sees extra hold uncertainty at the macro clock
# pins, and antenna.tcl removes it again before the stage writes its SDC.
set ::flm_macro_clocks [get_pins -quiet -of_objects \
  [get_cells -quiet -hierarchical -filter "ref_name =~ RM_IHPSG13_*"] -filter "name =~ *_CLK"]
if {[llength $::flm_macro_clocks] > 0} {
  set_clock_uncertainty -hold $::env(FLM_MACRO_HOLD_MARGIN) $::flm_macro_clocks
}
