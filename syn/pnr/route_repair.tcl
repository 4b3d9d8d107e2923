# HOLD AND ANTENNA REPAIR ON THE ROUTED DESIGN
# Sourced before the fill (PRE_FILLCELL_TCL), in a process that loaded the
# routed design. In the detailed route's own process the router keeps its
# pin access callbacks, and a hold buffer inserted there crashed it (signal 11
# in FlexPA::genInstAccessPoints), so the repair runs before any router call.
# The repairs at the clock tree and the global route see estimated wires,
# and the detailed route lays some wires and the clock nets differently, so a
# few hold paths that had their margin on the estimate end negative. Here the
# hold slack is read from the extracted wires at both corners, the paths
# under FLM_ROUTE_HOLD_MARGIN take delay cells, the cells are legalized, the
# touched nets are routed again, and the antenna check and diode repair run
# until the check is clean or FLM_ROUTE_ANTENNA_PASSES passes have run.
# The clock period, the SDC and the pass criteria are unchanged.

set flm_hold_margin [expr {[info exists ::env(FLM_ROUTE_HOLD_MARGIN)] ? $::env(FLM_ROUTE_HOLD_MARGIN) : 0.05}]
set flm_antenna_passes [expr {[info exists ::env(FLM_ROUTE_ANTENNA_PASSES)] ? $::env(FLM_ROUTE_ANTENNA_PASSES) : 5}]
set flm_route_report [open $::env(REPORTS_DIR)/5_route_repair.rpt w]

# Router arguments as in the detailed route step
set flm_drt_args [list -output_drc $::env(REPORTS_DIR)/5_route_repair_drc.rpt \
  -output_maze $::env(RESULTS_DIR)/maze_repair.log -verbose 1]
append_env_var flm_drt_args dbProcessNode -db_process_node 1
append_env_var flm_drt_args OR_SEED -or_seed 1
append_env_var flm_drt_args OR_K -or_k 1
append_env_var flm_drt_args VIA_IN_PIN_MIN_LAYER -via_in_pin_bottom_layer 1
append_env_var flm_drt_args VIA_IN_PIN_MAX_LAYER -via_in_pin_top_layer 1
append_env_var flm_drt_args DISABLE_VIA_GEN -disable_via_gen 0
append_env_var flm_drt_args REPAIR_PDN_VIA_LAYER -repair_pdn_vias 1
append_env_var flm_drt_args DETAILED_ROUTE_END_ITERATION -droute_end_iter 1

proc flm_route {out} {
  detailed_route {*}$::flm_drt_args
  set drc [drt::detailed_route_num_drvs]
  puts $out "detailed route drc $drc"
  puts "route repair: detailed route drc $drc"
}

proc flm_extract {} {
  define_process_corner -ext_model_index 0 X
  extract_parasitics -ext_model_file $::env(RCX_RULES)
}

proc flm_slack_line {out stage} {
  foreach corner $::env(CORNERS) {
    foreach {check min_max} {setup -max hold -min} {
      set wns [sta::worst_slack $min_max -scene $corner]
      puts $out [format "%s %s %s wns %.4f" $stage $corner $check $wns]
      puts [format "route repair: %s %s %s wns %.4f" $stage $corner $check $wns]
    }
  }
}

# The nets whose pins or whose instances' places a repair changes.
proc flm_net_state {} {
  set state [dict create]
  foreach inst [[ord::get_db_block] getInsts] {
    dict set state inst:[$inst getName] [$inst getLocation]
  }
  foreach net [[ord::get_db_block] getNets] {
    if {[$net getSigType] ni {SIGNAL CLOCK RESET}} {
      continue
    }
    set pins {}
    foreach iterm [$net getITerms] {
      lappend pins [[$iterm getInst] getName]/[[$iterm getMTerm] getName]
    }
    dict set state net:[$net getName] [lsort $pins]
  }
  return $state
}

proc flm_unroute_touched {before} {
  set touched 0
  foreach net [[ord::get_db_block] getNets] {
    if {[$net getSigType] ni {SIGNAL CLOCK RESET}} {
      continue
    }
    set name [$net getName]
    set pins {}
    set moved 0
    foreach iterm [$net getITerms] {
      set inst [$iterm getInst]
      lappend pins [$inst getName]/[[$iterm getMTerm] getName]
      if {![dict exists $before inst:[$inst getName]] ||
          [dict get $before inst:[$inst getName]] ne [$inst getLocation]} {
        set moved 1
      }
    }
    set changed [expr {![dict exists $before net:$name] || [dict get $before net:$name] ne [lsort $pins]}]
    if {($changed || $moved) && [$net getWire] ne "NULL"} {
      odb::dbWire_destroy [$net getWire]
      incr touched
    } elseif {$changed || $moved} {
      incr touched
    }
  }
  return $touched
}

set_propagated_clock [all_clocks]
flm_extract
flm_slack_line $flm_route_report routed

set flm_hold_wns [sta::worst_slack -min]
if {$flm_hold_wns < $flm_hold_margin} {
  set before [flm_net_state]
  global_route -start_incremental
  repair_timing -hold -hold_margin $flm_hold_margin -max_buffer_percent 5 -verbose
  detailed_placement
  global_route -end_incremental -congestion_report_file $::env(REPORTS_DIR)/congestion_route_repair.rpt
  set touched [flm_unroute_touched $before]
  puts $flm_route_report "hold repair touched nets $touched"
  puts "route repair: hold repair touched $touched nets, routing them again"
  flm_route $flm_route_report
  flm_extract
  flm_slack_line $flm_route_report repaired
} else {
  puts $flm_route_report "hold repair not needed"
}

set flm_pass 0
set flm_violations [check_antennas]
puts $flm_route_report "antenna pass $flm_pass violations $flm_violations"
while {$flm_violations > 0 && $flm_pass < $flm_antenna_passes} {
  incr flm_pass
  repair_antennas -iterations 1
  flm_route $flm_route_report
  set flm_violations [check_antennas]
  puts $flm_route_report "antenna pass $flm_pass violations $flm_violations"
}
if {$flm_pass > 0} {
  flm_extract
  flm_slack_line $flm_route_report antennas
}
close $flm_route_report
