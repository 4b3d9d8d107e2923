# MACRO LOOKUP
# Macros are found by their master, so the same rows serve flm_top and every
# unit that holds some of them, whatever the hierarchy above the RAM wrapper.
proc flm_macros {master} {
  set found {}
  foreach inst [[ord::get_db_block] getInsts] {
    if {[[$inst getMaster] getName] eq $master} {
      lappend found $inst
    }
  }
  return [lsort -command flm_by_name $found]
}

proc flm_by_name {a b} {
  return [string compare [$a getName] [$b getName]]
}

proc flm_width {inst} {
  return [ord::dbu_to_microns [[$inst getMaster] getWidth]]
}

proc flm_height {inst} {
  return [ord::dbu_to_microns [[$inst getMaster] getHeight]]
}

set core [[ord::get_db_block] getCoreArea]
set left [ord::dbu_to_microns [$core xMin]]
set bottom [ord::dbu_to_microns [$core yMin]]
set right [ord::dbu_to_microns [$core xMax]]
set top [ord::dbu_to_microns [$core yMax]]

# Every signal pin of these macros is on one long edge (the south edge in R0).
# Macros of one row stand 10 um apart, inside their halos, so no cells are
# stranded between them.
set gap 10.0

# EDGE ROWS
# The macros block Metal1 to Metal4, so a macro standing in the core is a
# wall for every vertical route. They sit in two rows against the north and
# south edges instead, west to east in the order below, with their pins
# facing the core. The north row holds the 64-bit slot tile and the undo log,
# whose widest tile ends nearest the TCM pins on the east edge. The south row
# holds the 8-bit slot tile and the commit buffer beats, which end nearest
# the AXI4 pins on the east edge. The read data of every tile is registered
# before the SECDED decode, so the slot's two tiles can stand in different
# rows with their registers beside them.
set north_row {
  RM_IHPSG13_1P_256x64_c2_bm_bist
  RM_IHPSG13_1P_1024x8_c2_bm_bist
  RM_IHPSG13_1P_1024x32_c2_bm_bist
  RM_IHPSG13_1P_1024x64_c2_bm_bist
}
set south_row {
  RM_IHPSG13_1P_256x8_c3_bm_bist
  RM_IHPSG13_2P_256x16_c2_bm_bist
  RM_IHPSG13_2P_256x32_c2_bm_bist
}

set placed 0
foreach {row orient} [list $north_row R0 $south_row MX] {
  set x $left
  foreach master $row {
    foreach inst [flm_macros $master] {
      if {$x + [flm_width $inst] > $right} {
        error "macros.tcl: the [expr {$orient eq "R0" ? "north" : "south"}] row is wider than the core"
      }
      set y [expr {$orient eq "R0" ? $top - [flm_height $inst] : $bottom}]
      place_macro -macro_name [$inst getName] -location [list $x $y] -orientation $orient
      set x [expr {$x + [flm_width $inst] + $gap}]
      incr placed
    }
  }
}

set blocks 0
foreach inst [[ord::get_db_block] getInsts] {
  if {[[$inst getMaster] getType] eq "BLOCK"} {
    incr blocks
  }
}
if {$placed != $blocks} {
  error "macros.tcl: $placed of $blocks macros have a row"
}

# HALOS
# Rows are cut 20 um above and below each macro, which leaves the pin edge
# room for the escapes of about 150 nets per macro, and 10 um at its ends.
if {$blocks > 0} {
  cut_rows -halo_width_x 10 -halo_width_y 20
}
