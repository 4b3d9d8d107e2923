set pdk $::env(PDK_ROOT)/ihp-sg13g2/libs.ref
set platform $::env(FLOW_HOME)/platforms/ihp-sg13g2
set build [expr {[info exists ::env(BUILD)] ? $::env(BUILD) : "build"}]
set out $build/synth

# LIBRARIES
# Hold is repaired at the fast corner while setup is kept at the slow one.
define_corners slow fast
read_lef $platform/lef/sg13g2_tech.lef
read_lef $platform/lef/sg13g2_stdcell.lef
foreach lef [glob $pdk/sg13g2_sram/lef/*.lef] {
  read_lef $lef
}
read_liberty -corner slow $pdk/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
read_liberty -corner fast $pdk/sg13g2_stdcell/lib/sg13g2_stdcell_fast_1p32V_m40C.lib
foreach lib [glob $pdk/sg13g2_sram/lib/*_slow_1p08V_125C.lib] {
  read_liberty -corner slow $lib
}
foreach lib [glob $pdk/sg13g2_sram/lib/*_fast_1p32V_m55C.lib] {
  read_liberty -corner fast $lib
}

# DESIGN
file rename -force $out/flm_top.v $out/flm_top_mapped.v
read_verilog $out/flm_top_mapped.v
link_design flm_top
read_sdc syn/flm_top.sdc
set_false_path -from [get_cells u_rst_sync/*]

# HOLD REPAIR
# The SRAM macro inputs and the TCM write and read ports need more hold than
# a flop or an input delay gives, so delay buffers go in before timing. The
# netlist has no placement, so wires are not counted, and the layout repairs
# hold again on its own tree.
report_worst_slack -min -digits 3
repair_timing -hold -hold_margin 0.02
report_worst_slack -min -digits 3
report_worst_slack -max -digits 3
write_verilog $out/flm_top.v
