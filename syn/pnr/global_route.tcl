# The incremental reroute after the global route repair aborted with
# GRT-0183 (heap underflow in 3D maze routing) at the platform adjustment of
# 0.05. At 0.10 the same netlist routes, and no layer overflows at either.
set_global_routing_layer_adjustment Metal2-Metal5 0.10

# HOLD MARGIN AT THE MACRO CLOCK PINS
# The estimate of the global route gives the register clock leaves more wire
# delay than the extracted wires do, while the macro clock pins hang on a
# chain of delay buffers with short wires. After the detailed route the
# registers launch earlier against the macros, and a path into a macro that
# the repair here left at its 0.2 ns margin ended at -0.006 ns. The repair
# here therefore sees extra hold uncertainty at the macro clock pins, and
# antenna.tcl removes it again before the stage writes its SDC.
set ::flm_macro_clocks [get_pins -quiet -of_objects \
  [get_cells -quiet -hierarchical -filter "ref_name =~ RM_IHPSG13_*"] -filter "name =~ *_CLK"]
if {[llength $::flm_macro_clocks] > 0} {
  set_clock_uncertainty -hold $::env(FLM_MACRO_HOLD_MARGIN) $::flm_macro_clocks
}
