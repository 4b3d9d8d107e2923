set pdk $::env(PDK_ROOT)/ihp-sg13g2/libs.ref
set build [expr {[info exists ::env(BUILD)] ? $::env(BUILD) : "build"}]
set out $build/synth
set corner $::env(STA_CORNER)

# LIBRARIES
# Setup is checked at the slow corner and hold at the fast one. The clock is
# ideal and no wire load model is used.
switch $corner {
  slow {
    set stdcell_corner slow_1p08V_125C
    set sram_corner slow_1p08V_125C
    set check max
  }
  fast {
    set stdcell_corner fast_1p32V_m40C
    set sram_corner fast_1p32V_m55C
    set check min
  }
  default {
    puts "sta: unknown corner $corner"
    exit 1
  }
}

set libs [list $pdk/sg13g2_stdcell/lib/sg13g2_stdcell_$stdcell_corner.lib]
set sram_libs [glob -nocomplain $pdk/sg13g2_sram/lib/*_$sram_corner.lib]
if {[llength $sram_libs] == 0} {
  puts "sta: no SRAM library for $sram_corner"
  exit 1
}
foreach lib [concat $libs $sram_libs] {
  if {![file readable $lib] || [catch {read_liberty $lib} message]} {
    puts "sta: cannot read $lib"
    exit 1
  }
}

# DESIGN
if {[catch {
  read_verilog $out/flm_top.v
  link_design flm_top
  read_sdc syn/flm_top.sdc
} message]} {
  puts "sta: $message"
  exit 1
}

# The synchronized reset drives every flop and is not buffered before
# placement, so its paths are left to the layout flow.
set_false_path -from [get_cells u_rst_sync/*]

# WHOLE DESIGN
set report $out/sta_$corner.rpt
set fh [open $report w]
puts $fh "corner $corner ($stdcell_corner), $check paths, ideal clock, no wire load"
close $fh

with_output_to_variable worst [list report_worst_slack -$check -digits 3]
with_output_to_variable tns [list report_tns -$check -digits 3]
if {![regexp {(-?[0-9.]+)\s*$} [string trim $worst] -> wns_value] ||
    ![regexp {(-?[0-9.]+)\s*$} [string trim $tns] -> tns_value]} {
  puts "sta: cannot read the slack report"
  exit 1
}
if {$wns_value > 0} {
  set wns_value 0.000
}

# PER UNIT
# A path belongs to the unit of its endpoint, or to the unit of its
# startpoint when it ends at an output port.
# The report body is run in another scope, so it is built as a list.
with_output_to_variable paths [list report_checks -path_delay $check \
  -group_path_count 1000000 -endpoint_path_count 1 -format summary -digits 3]
array set unit_wns {}
array set unit_tns {}
array set unit_fail {}
array set unit_paths {}
set parsed 0
foreach line [split $paths "\n"] {
  if {![regexp {^(\S+) \([^)]*\)\s+(\S+) \([^)]*\)\s+(-?[0-9.]+)\s*$} $line -> from to slack]} {
    continue
  }
  incr parsed
  if {[string first / $to] >= 0} {
    set unit [lindex [split $to /] 0]
  } elseif {[string first / $from] >= 0} {
    set unit [lindex [split $from /] 0]
  } else {
    set unit ports
  }
  if {![info exists unit_wns($unit)]} {
    set unit_wns($unit) $slack
    set unit_tns($unit) 0.0
    set unit_fail($unit) 0
    set unit_paths($unit) {}
  }
  if {$slack < $unit_wns($unit)} {
    set unit_wns($unit) $slack
  }
  if {$slack < 0} {
    set unit_tns($unit) [expr {$unit_tns($unit) + $slack}]
    incr unit_fail($unit)
  }
  lappend unit_paths($unit) [list $slack $from $to]
}
if {$parsed == 0} {
  puts "sta: no path found in the $check report"
  exit 1
}

set fh [open $report a]
puts $fh "worst slack $wns_value ns, total negative slack $tns_value ns, $parsed endpoints\n"
puts $fh [format "%-14s %10s %12s %8s" unit wns tns failing]
foreach unit [lsort [array names unit_wns]] {
  puts $fh [format "%-14s %10.3f %12.3f %8d" $unit $unit_wns($unit) $unit_tns($unit) \
    $unit_fail($unit)]
}
foreach unit [lsort [array names unit_wns]] {
  puts $fh "\n$unit, worst paths"
  set worst_paths [lrange [lsort -real -index 0 $unit_paths($unit)] 0 9]
  foreach path $worst_paths {
    lassign $path slack from to
    puts $fh [format "  %9.3f  %s -> %s" $slack $from $to]
  }
}
puts $fh "\nWORST PATH"
close $fh
report_checks -path_delay $check -digits 3 -fields {fanout} >> $report

puts "sta: $corner wns $wns_value tns $tns_value"
exit 0
