# MACRO LOOKUP
# A macro is found by the end of its path below the RAM wrapper's user, so
# the hierarchy above the wrapper may change without touching this file.
proc flm_macro {pattern} {
  set found {}
  foreach inst [[ord::get_db_block] getInsts] {
    if {[[$inst getMaster] getType] ne "BLOCK"} {
      continue
    }
    set path [string map {\\ {}} [$inst getName]]
    if {[regexp "(^|\\.)$pattern\$" $path]} {
      lappend found $inst
    }
  }
  if {[llength $found] != 1} {
    error "macros.tcl: [llength $found] macros match $pattern"
  }
  return [lindex $found 0]
}

proc flm_width {inst} {
  return [ord::dbu_to_microns [[$inst getMaster] getWidth]]
}

proc flm_height {inst} {
  return [ord::dbu_to_microns [[$inst getMaster] getHeight]]
}

proc flm_place {inst x y orient} {
  place_macro -macro_name [$inst getName] -location [list $x $y] -orientation $orient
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

# UNDO LOG
# North-west corner, pins facing south toward the write tap and the log.
set log_tiles [list \
  [flm_macro {u_log\.u_ram\.gen_wide\[0\]\.u_macro\.gen_1024x64\.u_sram}] \
  [flm_macro {u_log\.u_ram\.gen_tail32\.u_macro\.gen_1024x32\.u_sram}] \
  [flm_macro {u_log\.u_ram\.gen_tail8\.u_macro\.gen_1024x8\.u_sram}]]
set x $left
foreach tile $log_tiles {
  flm_place $tile $x [expr {$top - [flm_height $tile]}] R0
  set x [expr {$x + [flm_width $tile] + $gap}]
}

# COMMIT BUFFER BEATS
# South-west corner, mirrored so the pins face north toward the commit buffer.
set beat_tiles [list \
  [flm_macro {u_beat_ram\.gen_wide\[0\]\.u_macro\.gen_256x32\.u_sram}] \
  [flm_macro {u_beat_ram\.gen_wide\[1\]\.u_macro\.gen_256x32\.u_sram}] \
  [flm_macro {u_beat_ram\.gen_tail16\.u_macro\.gen_256x16\.u_sram}]]
set x $left
foreach tile $beat_tiles {
  flm_place $tile $x $bottom MX
  set x [expr {$x + [flm_width $tile] + $gap}]
}

# CHECKPOINT SLOTS
# Against the west edge, back to back, slot 0 with its pins facing south and
# slot 1 with its pins facing north, in the middle of the core where no pin
# traffic runs north and south. Against the east edge, the pair stood between
# the TCM logic and the comparator, and the nets that crossed it overflowed
# the global route, because no vertical track crosses a macro. The 8 bit tile
# sits 40 um east of the 64 bit tile, with the pin edges in line, so that the
# nets between the two halves cross there.
set slot_gap 40.0
set slot0_bottom [expr {$bottom + 940.0}]
foreach slot {0 1} {
  set wide [flm_macro "u_slots\\.gen_slot\\\[$slot\\\]\\.u_ram\\.gen_wide\\\[0\\\]\\.u_macro\\.gen_256x64\\.u_sram"]
  set tail [flm_macro "u_slots\\.gen_slot\\\[$slot\\\]\\.u_ram\\.gen_tail8\\.u_macro\\.gen_256x8\\.u_sram"]
  set tail_x [expr {$left + [flm_width $wide] + $slot_gap}]
  if {$slot == 0} {
    flm_place $wide $left $slot0_bottom R0
    flm_place $tail $tail_x $slot0_bottom R0
  } else {
    set edge [expr {$slot0_bottom + 2 * [flm_height $wide] + $gap}]
    flm_place $wide $left [expr {$edge - [flm_height $wide]}] MX
    flm_place $tail $tail_x [expr {$edge - [flm_height $tail]}] MX
  }
}

# HALOS
# Rows are cut 20 um above and below each macro, which leaves the pin edge
# room for the escapes of about 150 nets per macro, and 10 um at its ends.
cut_rows -halo_width_x 10 -halo_width_y 20
