# SLACK PER CORNER
# The stock final report gives the worst slack over all corners only, so the
# checker reads each corner from this report.
set corner_report $::env(REPORTS_DIR)/6_corners.rpt
set out [open $corner_report w]

foreach corner $::env(CORNERS) {
  foreach {check min_max} {setup -max hold -min} {
    set wns [sta::worst_slack $min_max -scene $corner]
    set tns [sta::total_negative_slack $min_max -scene $corner]
    puts $out [format "slack %s %s wns %.4f tns %.4f" $corner $check $wns $tns]
  }
}

# UNROUTED NETS
# A signal net with two or more terminals and no wire is unrouted.
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] ni {SIGNAL CLOCK RESET SCAN ANALOG}} {
    continue
  }
  set terms [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$terms >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
    puts $out "unrouted net [$net getName]"
  }
}
puts $out "unrouted nets $unrouted"

# ANTENNAS
set antenna_violations [check_antennas -report_file $::env(REPORTS_DIR)/6_antennas.log]
puts $out "antenna violations $antenna_violations"
close $out

# PATHS OF INTEREST
set path_report $::env(REPORTS_DIR)/6_corner_paths.rpt
set fields {slew cap input net fanout}
report_checks -path_delay max -scenes slow -fields $fields -format full_clock_expanded \
  > $path_report
report_checks -path_delay min -scenes fast -fields $fields -format full_clock_expanded \
  >> $path_report

# TCM read data through the write tap to the main half
set tcm_rsp [get_ports -quiet tcm_mem_rsp_i*]
set core_rsp [get_ports -quiet main_tcm_rsp_o*]
if {[llength $tcm_rsp] > 0 && [llength $core_rsp] > 0} {
  report_checks -path_delay max -scenes slow -from $tcm_rsp -to $core_rsp -fields $fields \
    -format full_clock_expanded >> $path_report
}

# Hold at the TCM request ports and the SRAM macro inputs
set tcm_req [get_ports -quiet {tcm_mem_req_o* chk_tcm_mem_req_o*}]
if {[llength $tcm_req] > 0} {
  report_checks -path_delay min -scenes fast -to $tcm_req -fields $fields \
    -format full_clock_expanded >> $path_report
}
set macros [get_cells -quiet -hierarchical -filter "ref_name =~ RM_IHPSG13_*"]
if {[llength $macros] > 0} {
  set macro_inputs [get_pins -of_objects $macros -filter "direction == input"]
  report_checks -path_delay min -scenes fast -to $macro_inputs -fields $fields \
    -format full_clock_expanded >> $path_report
}

# Failing endpoints, setup at the slow corner and hold at the fast corner
report_checks -path_delay max -scenes slow -slack_max 0 -group_path_count 1000 -format end \
  >> $path_report
report_checks -path_delay min -scenes fast -slack_max 0 -group_path_count 1000 -format end \
  >> $path_report
