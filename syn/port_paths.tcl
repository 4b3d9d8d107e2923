set pdk $::env(PDK_ROOT)/ihp-sg13g2/libs.ref
set build [expr {[info exists ::env(BUILD)] ? $::env(BUILD) : "build"}]
set out $build/synth

proc fail {message} {
  puts "port paths: FAIL ($message)"
  exit 1
}

# DESIGN
# Only the structure of the netlist is read here, so the clock is the one
# constraint. The asynchronous clear arcs of the flops are disabled, because
# the reset of an output through its flop is not a path through logic.
set corner slow_1p08V_125C
set libs [concat [list $pdk/sg13g2_stdcell/lib/sg13g2_stdcell_$corner.lib] \
  [glob -nocomplain $pdk/sg13g2_sram/lib/*_$corner.lib]]
foreach lib $libs {
  if {![file readable $lib] || [catch {read_liberty $lib}]} {
    fail "cannot read $lib"
  }
}
if {[catch {
  read_verilog $out/flm_top.v
  link_design flm_top
  create_clock -name clk_i -period 12.5 [get_ports clk_i]
  foreach cell [get_lib_cells */sg13g2_df*] {
    foreach pin {RESET_B SET_B} {
      if {[llength [get_lib_pins -quiet [get_full_name $cell]/$pin]] > 0} {
        set_disable_timing -from $pin -to Q $cell
      }
    }
  }
} message]} {
  fail $message
}

# ALLOWED PATHS
# One line per output field of the specification's table: port, msb, lsb,
# port width, most logic cells, then port, msb, lsb and width of each input.
array set allowed {}
set fh [open $out/port_allowed.txt r]
while {[gets $fh line] >= 0} {
  if {[llength $line] < 9 || ([llength $line] - 5) % 4 != 0} {
    fail "cannot read the allowed path '$line'"
  }
  lappend allowed([lindex $line 0]) [lrange $line 1 end]
}
close $fh

proc port_bit {name} {
  if {[regexp {^(\w+)\[([0-9]+)\]$} $name -> port bit]} {
    return [list $port $bit]
  }
  return [list $name 0]
}

# Cell limit and inputs of the table row that holds an output bit, or empty.
# A bit in two rows would lose the inputs of one of them.
proc allowed_row {name} {
  global allowed
  lassign [port_bit $name] port bit
  if {![info exists allowed($port)]} {
    return {}
  }
  set found {}
  foreach row $allowed($port) {
    lassign $row msb lsb
    if {$bit <= $msb && $bit >= $lsb} {
      if {$found ne {}} {
        fail "$name is in two rows of the allowed paths"
      }
      set found [lrange $row 3 end]
    }
  }
  return $found
}

proc input_allowed {row name} {
  lassign [port_bit $name] port bit
  foreach {source msb lsb width} [lrange $row 1 end] {
    if {$source eq $port && $bit <= $msb && $bit >= $lsb} {
      return 1
    }
  }
  return 0
}

# REPORT PARSING
# A path becomes a list of its startpoint, the startpoint class and the
# instance, cell and pin of every step after the startpoint. Every line of
# the report must be one of the known forms.
proc is_passive {cell} {
  return [regexp {^sg13g2_(buf|inv|dlygate)} $cell]
}

proc read_path {args} {
  with_output_to_variable text [concat report_checks $args \
    [list -unconstrained -fields {input_pin} -digits 3 -format full]]
  set start ""
  set kind ""
  set steps {}
  set section header
  foreach line [split $text "\n"] {
    if {[string trim $line] eq ""} {
      continue
    }
    if {$line eq "No paths found."} {
      return {}
    }
    if {[regexp {^Startpoint: (\S+)(?: \((.*)\))?$} $line -> start kind]} {
      continue
    }
    if {[regexp {^\s+\((.*)\)$} $line -> continued]} {
      if {$kind eq ""} {
        set kind $continued
      }
      continue
    }
    if {[regexp {^(Endpoint|Path Group|Path Type): } $line] ||
        [regexp {^\s*Delay\s+Time\s+Description$} $line] ||
        [regexp {^-+$} $line] || $line eq "(Path is unconstrained)"} {
      continue
    }
    if {[regexp {^\s+-?[0-9.]+\s+data arrival time$} $line]} {
      set section done
      continue
    }
    if {[regexp {^\s*-?[0-9.]+\s+-?[0-9.]+\s+[\^v]?\s*(input external delay|clock .*)$} $line]} {
      continue
    }
    if {[regexp {^\s*-?[0-9.]+\s+-?[0-9.]+\s+[\^v]\s+(\S+) \((\S+)\)$} $line -> pin cell]} {
      if {$section ne "done"} {
        if {$cell eq "in" || $cell eq "out"} {
          lappend steps [list $pin port $pin]
        } else {
          lappend steps [list [file dirname $pin] $cell $pin]
        }
      }
      continue
    }
    fail "cannot read the report line '$line'"
  }
  if {$start eq "" || [llength $steps] == 0} {
    fail "no path in the report of $args"
  }
  global paths
  incr paths

  # Class of the startpoint
  set first [lindex $steps 0]
  if {[string match "input port*" $kind]} {
    set class input
  } elseif {[regexp {^sg13g2_(df|sdf)} [lindex $first 1]]} {
    set class flop
  } elseif {[regexp {^RM_IHPSG13_} [lindex $first 1]]} {
    set class macro
  } else {
    fail "unknown startpoint $start ($kind)"
  }

  # Steps after the startpoint: the flop or the input port itself is left out
  set after {}
  foreach step $steps {
    if {[lindex $step 0] ne [lindex $first 0]} {
      lappend after $step
    }
  }
  return [list $start $class $after]
}

# Logic instances of a path in order, each with the pin the path enters by.
proc logic_cells {after {stop ""}} {
  set cells {}
  set seen {}
  foreach step $after {
    lassign $step instance cell pin
    if {$pin eq $stop} {
      break
    }
    if {$cell eq "port" || [is_passive $cell] || [lsearch -exact $seen $instance] >= 0} {
      continue
    }
    lappend seen $instance
    lappend cells [list $instance $cell $pin]
  }
  return $cells
}

# CHECK OF ONE PATH
# The logic cells of a path must be within the limit, and every other input
# of each must come from a flop or from an allowed input. Logic on such an
# input counts toward the limit.
set violations {}
set checked 0
set paths 0

proc violation {output message} {
  global violations
  lappend violations "$output: $message"
}

proc check_path {port output path limit row} {
  lassign $path start class after
  if {$class eq "macro"} {
    violation $output "driven from the RAM macro $start"
    return
  }
  set cells [logic_cells $after]
  if {[llength $cells] > $limit} {
    set names [lmap cell [lrange $cells 0 3] {lindex $cell 1}]
    if {[llength $cells] > 4} {
      lappend names ...
    }
    violation $output "[llength $cells] logic cells after $start ([join $names {, }])"
    return
  }
  if {$row eq {} && [llength $cells] == 1} {
    set cell [lindex $cells 0 1]
    if {![regexp {^sg13g2_(mux2|and2|or2|nand2|nor2|nand2b|nor2b)_} $cell]} {
      violation $output "$cell after $start is not a 2:1 mux"
      return
    }
  }
  foreach cell $cells {
    lassign $cell instance type entry
    foreach pin [get_pins -of_objects [get_cells $instance] -filter "direction == input"] {
      set name [get_full_name $pin]
      if {$name eq $entry} {
        continue
      }
      set side [read_path -through $pin -to $port]
      if {$side eq {}} {
        continue
      }
      lassign $side side_start side_class side_after
      if {$side_class eq "input" && ($row eq {} || ![input_allowed $row $side_start])} {
        violation $output "$name of $type comes from the input $side_start"
      } elseif {$side_class eq "macro"} {
        violation $output "$name of $type comes from the RAM macro $side_start"
      } elseif {[llength [logic_cells $side_after $name]] + [llength $cells] > $limit} {
        violation $output "$name of $type has logic after $side_start"
      }
    }
  }
}

# EVERY OUTPUT BIT
# The fan-in of an output gives every startpoint that reaches it, through
# enabled timing arcs. Its worst path from the inputs among them and its
# worst path from the registers and macros among them are both checked.
# rst_ni reaches the outputs through the clear arcs only, which are off.
array set input_names {}
foreach port [all_inputs -no_clocks] {
  set input_names([get_full_name $port]) 1
}
array set clock_pins {}
foreach pin [all_registers -clock_pins] {
  set clock_pins([get_full_name $pin]) 1
}
foreach port [all_outputs] {
  set name [get_full_name $port]
  incr checked
  set row [allowed_row $name]
  set limit [expr {$row eq {} ? 2 : [lindex $row 0]}]

  set sources {}
  set source_ports {}
  set registers {}
  foreach start [get_fanin -to $port -startpoints_only -flat -trace_arcs enabled] {
    set start_name [get_full_name $start]
    if {[info exists input_names($start_name)]} {
      if {$start_name ne "rst_ni"} {
        lappend sources $start_name
        lappend source_ports $start
      }
    } elseif {[info exists clock_pins($start_name)]} {
      lappend registers $start
    } elseif {$start_name ne $name} {
      fail "unknown startpoint $start_name of $name"
    }
  }

  # Inputs
  if {[llength $sources] > 0} {
    set refused {}
    foreach source $sources {
      if {$row eq {} || ![input_allowed $row $source]} {
        lappend refused $source
      }
    }
    if {[llength $refused] > 0} {
      set shown [lrange $refused 0 3]
      set more [expr {[llength $refused] > 4 ? " and [expr {[llength $refused] - 4}] more" : ""}]
      violation $name "path from [join $shown {, }]$more"
    }
  }

  # A 2:1 mux may be mapped as two cells, so up to two cells are taken as a
  # mux only while the whole fan-in is at most its select and two data bits.
  set fanin [expr {[llength $sources] + [llength $registers]}]
  if {$limit <= 2 && $fanin > 3} {
    violation $name "fan-in of $fanin startpoints is wider than a 2:1 mux"
  }

  # Worst path of each startpoint class. The unfiltered report is the worst
  # path of its own class, and a filtered one is run only for the other.
  if {[llength $sources] == 0 && [llength $registers] == 0} {
    continue
  }
  set worst [read_path -to $port]
  if {$worst eq {}} {
    fail "no path to $name although its fan-in has startpoints"
  }
  check_path $port $name $worst $limit $row
  if {[lindex $worst 1] eq "input" && [llength $registers] > 0} {
    set path [read_path -from $registers -to $port]
  } elseif {[lindex $worst 1] ne "input" && [llength $sources] > 0} {
    set path [read_path -from $source_ports -to $port]
  } else {
    set path {}
  }
  if {$path ne {}} {
    check_path $port $name $path $limit $row
  }
}

# SUMMARY
set report [open $out/port_paths.rpt w]
set summary "port paths: $checked output bits, $paths paths checked, [llength $violations] violations"
puts $report $summary
foreach line $violations {
  puts $report "  $line"
}
close $report
puts $summary
foreach line $violations {
  puts "  $line"
}
exit [expr {[llength $violations] > 0 ? 1 : 0}]
