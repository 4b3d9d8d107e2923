# MACRO HOLD MARGIN
# The extra hold uncertainty of global_route.tcl served the repair only.
if {[info exists ::flm_macro_clocks] && [llength $::flm_macro_clocks] > 0} {
  unset_clock_uncertainty -hold $::flm_macro_clocks
}

# ANTENNA REPAIR AT THE GLOBAL ROUTE
# The stock repair on the global route fixes most violations with jumpers,
# breaks of a long wire to the layer above, which the detailed route does not
# keep. On the reduced top it found 851 violations and fixed them with 1,482
# jumpers on 824 nets and 181 diodes, and the check after the detailed route
# still found 518, so the repair there took three diode passes with a reroute
# after each. The stock pass is skipped (SKIP_ANTENNA_REPAIR in config.mk),
# and this pass repairs with diodes alone, which the detailed route keeps,
# with a 30 % margin on every ratio for the wires that the detailed route
# lays longer than the global route estimated.
puts "Repair antennas with diodes and a 30 % ratio margin..."
repair_antennas -diode_only -ratio_margin 30 -iterations 5
check_placement -verbose
check_antennas -report_violating_nets -report_file $::env(REPORTS_DIR)/grt_antennas.log
