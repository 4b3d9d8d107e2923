set pdk $::env(PDK_ROOT)/ihp-sg13g2/libs.ref
set netlist $::env(GL_NETLIST)
set out $::env(GL_OUT)

set stdcell $pdk/sg13g2_stdcell/lib/sg13g2_stdcell_typ_1p20V_25C.lib
set sram_libs [glob -nocomplain $pdk/sg13g2_sram/lib/*_typ_1p20V_25C.lib]
if {![file readable $netlist]} {
  error "gl_netlist: cannot read $netlist"
}
if {![file readable $stdcell] || [llength $sram_libs] == 0} {
  error "gl_netlist: PDK libraries not found below $pdk"
}

# CELL MODELS
# Standard cells take their logic from the liberty functions, because
# Verilator does not accept the PDK's UDP models. The macros stay black boxes
# and get the PDK's behavioural models at compile time.
yosys read_liberty -ignore_miss_func $stdcell
foreach lib $sram_libs {
  yosys read_liberty -lib $lib
}
yosys read_verilog -defer $netlist
yosys hierarchy -check -top flm_top
yosys flatten
yosys rename flm_top flm_top_netlist
# Every flop cell brings its own reset inverter, and merging them leaves
# Verilator one reset net instead of thousands.
yosys opt_merge
yosys opt_clean

# MACRO NAMES
# Flattened macro instances carry dots and brackets in escaped names, which VPI
# can't look up, so they are renamed to plain identifiers.
yosys tee -q -o $out/macro_cells.txt select -list t:RM_IHPSG13_*
yosys cd flm_top_netlist
set renamed {}
set macros [open $out/macros.txt w]
set fh [open $out/macro_cells.txt r]
while {[gets $fh line] >= 0} {
  if {![regexp {^flm_top_netlist/(\S+)$} $line -> cell]} {
    continue
  }
  set original [string trimleft $cell \\]
  set plain [string trim [regsub -all {[^A-Za-z0-9_]+} $original _] _]
  yosys rename $cell $plain
  puts $macros "$plain $original"
  lappend renamed [list $plain $original]
}
close $fh
close $macros
yosys cd

# SLOT TILES
# The tiles of the checkpoint slot RAM, lowest bits first in the order of the
# RAM wrapper: the 64-bit tiles, then the 32, 16 and 8 bit tails. Synthesis joins
# the first level of the hierarchy with a slash and the rest with dots.
set tiles {}
foreach entry $renamed {
  lassign $entry plain original
  if {![regexp {(^|[./])u_slots[./]u_ram\.} $original]} {
    continue
  }
  if {[regexp {gen_wide\[([0-9]+)\]} $original -> index]} {
    set rank $index
  } elseif {[regexp {gen_tail(32|16|8|64)} $original -> tail]} {
    set rank [dict get {32 1000 16 1001 8 1002 64 1003} $tail]
  } else {
    error "gl_netlist: tile of $original not recognized"
  }
  lappend tiles [list $rank $plain]
}
set list [open $out/slots.txt w]
foreach tile [lsort -integer -index 0 $tiles] {
  puts $list [lindex $tile 1]
}
close $list

yosys write_verilog -noattr $out/flm_top_netlist.v
