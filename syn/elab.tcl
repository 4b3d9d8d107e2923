set build [expr {[info exists ::env(BUILD)] ? $::env(BUILD) : "build"}]

yosys read_slang -DSYNTHESIS -f rtl/flm_top.f --top flm_top
yosys hierarchy -check -top flm_top
yosys proc
yosys flatten
yosys opt_clean
yosys opt_expr -mux_undef
yosys opt_clean -purge

yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
yosys check -assert

# The slang frontend drives a variable that nothing assigns with x, which
# check does not report, so x constants in the netlist are searched instead.
yosys write_rtlil $build/elab/flm_top.il
set netlist [open $build/elab/flm_top.il r]
set undriven 0
while {[gets $netlist line] >= 0} {
  if {[regexp {^\s*connect .*[0-9]+'[01]*x} $line] && ![regexp {connect \\CLK 1'x} $line]} {
    puts "elab: x-driven net: [string trim $line]"
    incr undriven
  }
}
close $netlist
if {$undriven > 0} {
  error "elab: $undriven undriven connections"
}
puts "elab: no latch, logic loop, undriven or multiply driven net"
