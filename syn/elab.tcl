set build [expr {[info exists ::env(BUILD)] ? $::env(BUILD) : "build"}]

# The reduced layout top is checked as well, so a unit that breaks at the
# smaller configuration is found here and not in the layout flow.
set tops [list flm_top {} flm_top_reduced syn/pnr/flm_top_reduced.sv]
set failures 0

foreach {top extra} $tops {
  yosys design -reset
  yosys read_slang -DSYNTHESIS -f rtl/flm_top.f {*}$extra --top $top
  yosys hierarchy -check -top $top

  # PORTS
  yosys tee -q -o $build/elab/${top}_ports.txt select -list $top/x:*

  yosys proc
  yosys flatten
  yosys opt_clean
  yosys opt_expr -mux_undef
  yosys opt_clean -purge

  yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
  yosys check -assert

  # The slang frontend drives a variable that nothing assigns with x, which
  # check does not report, so x constants in the netlist are searched instead.
  yosys write_rtlil $build/elab/$top.il
  set netlist [open $build/elab/$top.il r]
  set undriven 0
  while {[gets $netlist line] >= 0} {
    if {[regexp {^\s*connect .*[0-9]+'[01]*x} $line] && ![regexp {connect \\CLK 1'x} $line]} {
      puts "elab: $top: x-driven net: [string trim $line]"
      incr undriven
    }
  }
  close $netlist
  if {$undriven > 0} {
    puts "elab: $top: $undriven undriven connections"
    incr failures
  } else {
    puts "elab: $top: no latch, logic loop, undriven or multiply driven net"
  }
}

# The reduced top must have exactly the ports of flm_top, so the SDC and the
# pin placement apply to both.
set port_lists {}
foreach top {flm_top flm_top_reduced} {
  set fh [open $build/elab/${top}_ports.txt r]
  set names {}
  foreach line [split [read $fh] "\n"] {
    if {[regexp "^$top/(.+)$" [string trim $line] -> name]} {
      lappend names $name
    }
  }
  close $fh
  if {[llength $names] == 0} {
    puts "elab: no port of $top listed"
    incr failures
  }
  lappend port_lists [lsort $names]
}
if {[lindex $port_lists 0] ne [lindex $port_lists 1]} {
  puts "elab: flm_top_reduced does not have the ports of flm_top"
  incr failures
}

if {$failures > 0} {
  error "elab: $failures failed checks"
}
