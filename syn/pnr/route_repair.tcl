# ANTENNA REPAIR AND HOLD REPORT ON THE ROUTED DESIGN
# Sourced after the detailed route (POST_DETAIL_ROUTE_TCL), in the router's
# own process, so each diode pass is routed incrementally. The antenna check
# and the diode repair run until the check is clean or FLM_ROUTE_ANTENNA_PASSES
# passes have run, and the slack of every corner is reported from the
# extracted wires before and after them.
#
# Hold is not repaired here. A hold buffer inserted in this process crashed
# the router's pin access (signal 11 in FlexPA::genInstAccessPoints), which
# has no callback for a new instance, and in a new process the router takes
# the whole design again and stops on the non-orthogonal pin wires at the die
# edge (DRT-1010). The hold margin that the routed wires need is given to the
# repair at the global route instead (global_route.tcl).

set flm_antenna_passes [expr {[info exists ::env(FLM_ROUTE_ANTENNA_PASSES)] ? $::env(FLM_ROUTE_ANTENNA_PASSES) : 5}]
set flm_route_report [open $::env(REPORTS_DIR)/5_route_repair.rpt w]

# The extraction annotates the timer only through a SPEF file, as in the final
# report. Without it the timer sees no wires at all.
proc flm_routed_slack {out stage} {
  define_process_corner -ext_model_index 0 X
  extract_parasitics -ext_model_file $::env(RCX_RULES)
  set spef $::env(RESULTS_DIR)/5_route_$stage.spef
  write_spef $spef
  read_spef $spef
  foreach corner $::env(CORNERS) {
    foreach {check min_max} {setup -max hold -min} {
      set wns [sta::worst_slack $min_max -scene $corner]
      puts $out [format "%s %s %s wns %.4f" $stage $corner $check $wns]
      puts [format "route repair: %s %s %s wns %.4f" $stage $corner $check $wns]
    }
  }
}

set_propagated_clock [all_clocks]
flm_routed_slack $flm_route_report routed

# DIODE PASSES
set flm_pass 0
set flm_violations [check_antennas]
puts $flm_route_report "antenna pass $flm_pass violations $flm_violations"
while {$flm_violations > 0 && $flm_pass < $flm_antenna_passes} {
  incr flm_pass
  repair_antennas -iterations 1
  detailed_route {*}$::all_args
  set flm_violations [check_antennas]
  puts $flm_route_report "antenna pass $flm_pass violations $flm_violations"
}
if {$flm_pass > 0} {
  flm_routed_slack $flm_route_report antennas
}
close $flm_route_report
