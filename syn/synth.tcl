set pdk $::env(PDK_ROOT)/ihp-sg13g2/libs.ref
set build [expr {[info exists ::env(BUILD)] ? $::env(BUILD) : "build"}]
set out $build/synth

# LIBRARIES
# Mapping uses the slow corner, which is the one that limits setup.
set corner slow_1p08V_125C
set stdcell $pdk/sg13g2_stdcell/lib/sg13g2_stdcell_$corner.lib
set sram_libs [glob $pdk/sg13g2_sram/lib/*_$corner.lib]
set dont_use {sg13g2_lgcp_1 sg13g2_sighold sg13g2_slgcp_1 sg13g2_dfrbp_2}
set period_ps 12500

foreach lib [concat $sram_libs [list $stdcell]] {
  if {![file readable $lib]} {
    error "synth: cannot read $lib"
  }
}

set dont_use_args {}
foreach cell $dont_use {
  lappend dont_use_args -dont_use $cell
}

foreach lib $sram_libs {
  yosys read_liberty -lib $lib
}
yosys read_liberty -lib $stdcell

# ELABORATION
yosys read_slang -DSYNTHESIS -DFLM_SRAM_MACROS -f rtl/flm_top.f -f rtl/flm_macros.f \
  --top flm_top --keep-hierarchy
yosys hierarchy -check -top flm_top

# UNIT BOUNDARIES
# Every instance of the top level keeps its own module, named after the unit
# module, and everything below it is flattened into it. The synchronizer
# wrappers appear twice, so those take the instance name as well.
yosys tee -q -o $out/modules.txt ls
set units {}
set fh [open $out/modules.txt r]
while {[gets $fh line] >= 0} {
  if {[regexp {^\s*(flm_\w+)\$flm_top\.(u_\w+)\s*$} $line -> base inst]} {
    lappend units [list $base $inst]
  }
}
close $fh
if {[llength $units] == 0} {
  error "synth: no unit found below flm_top"
}

set named {}
set unit_map [open $out/units.txt w]
foreach unit $units {
  lassign $unit base inst
  set count [llength [lsearch -all -index 0 $units $base]]
  set name [expr {$count == 1 ? $base : "${base}_[string range $inst 2 end]"}]
  yosys rename "$base\$flm_top.$inst" $name
  yosys chtype -map "$base\$flm_top.$inst" $name flm_top
  yosys setattr -mod -set keep_hierarchy 1 $name
  puts $unit_map "$inst $name"
  lappend named [list $inst $name]
}
close $unit_map

# GENERIC SYNTHESIS
yosys synth -top flm_top -flatten

# SLOT RAM INPUT REGISTERS
# The slot RAM's address and write data flops must have no reset, so that a reset
# asserted in mid-write cannot move the write into the other slot. Every flop that
# drives them must be of a type without reset, and all 80 must be found.
set held {flm_slot_store/w:ram_addr_q flm_slot_store/w:ram_wdata_q %u %ci1:+[Q] flm_slot_store/t:* %i}
set no_reset {t:$_DFF_P_ t:$_DFFE_PP_ t:$_DFFE_PN_ %u %u}
yosys select -assert-count 80 {*}$held
yosys select -assert-none {*}$held {*}$no_reset %d

# TECHNOLOGY MAPPING
yosys dfflibmap -liberty $stdcell {*}$dont_use_args
# The script buffers high fanout, register outputs included, and sizes
# gates for the cycle time. Flop reset pins are not seen by abc, so the
# synchronized reset stays unbuffered until placement.
set constr [open $out/abc.constr w]
puts $constr "set_driving_cell sg13g2_buf_4"
puts $constr "set_load 6.0"
close $constr
yosys abc -script syn/abc.script -D $period_ps -constr $out/abc.constr -liberty $stdcell \
  {*}$dont_use_args
yosys opt_clean -purge
yosys setundef -zero
yosys hilomap -singleton -hicell sg13g2_tiehi L_HI -locell sg13g2_tielo L_LO
yosys splitnets
yosys insbuf -buf sg13g2_buf_1 A X
yosys opt_clean -purge
yosys check -assert

# Cells take the name of the signal they drive, so a timing report names the
# register of the source.
yosys rename -wire -suffix _reg t:sg13g2_df*

# REPORTS AND NETLIST
set stat_args [list -liberty $stdcell]
foreach lib $sram_libs {
  lappend stat_args -liberty $lib
}
yosys tee -q -o $out/area.txt stat {*}$stat_args
yosys write_verilog -noattr -noexpr $out/flm_top.v

# AREA PER UNIT
# Cells and area of every unit come from its stat block. Macros are counted
# among the cells and their area is part of the unit area.
array set unit_cells {}
array set unit_macros {}
array set unit_area {}
set module ""
set fh [open $out/area.txt r]
while {[gets $fh line] >= 0} {
  if {[regexp {^=== (\S+) ===} $line -> module]} {
    set unit_macros($module) 0
  } elseif {$module eq ""} {
    continue
  } elseif {[regexp {^\s+([0-9]+)\s+\S+\s+cells$} $line -> count]} {
    set unit_cells($module) $count
  } elseif {[regexp {^\s+([0-9]+)\s+\S+\s+RM_IHPSG13_} $line -> count]} {
    incr unit_macros($module) $count
  } elseif {[regexp {^\s+Chip area for (?:top )?module '\\(\S+)': ([0-9.]+)} $line -> name value]} {
    set unit_area($name) $value
  }
}
close $fh

set table [open $out/area_units.txt w]
puts $table [format "%-14s %-22s %8s %7s %14s" instance module cells macros "area (um2)"]
foreach unit [lsort -index 1 $named] {
  lassign $unit inst name
  if {![info exists unit_area($name)] || ![info exists unit_cells($name)]} {
    error "synth: no area for $name"
  }
  puts $table [format "%-14s %-22s %8d %7d %14.0f" $inst $name $unit_cells($name) $unit_macros($name) \
    $unit_area($name)]
}
if {![info exists unit_area(flm_top)]} {
  error "synth: no area for flm_top"
}
# The design hierarchy block comes last, so flm_top holds the totals.
puts $table [format "%-14s %-22s %8d %7d %14.0f" total flm_top $unit_cells(flm_top) $unit_macros(flm_top) \
  $unit_area(flm_top)]
close $table
