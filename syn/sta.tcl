# =============================================================================
# sta.tcl
# Slow-corner timing, area and macros of a netlist
# =============================================================================

set top          $::env(DBS_TOP)
set report_file  $::env(DBS_REPORT)
set paths_file   $::env(DBS_PATHS)
set path_count   20
set all_count    10000000
set slew_limit   300

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------
# The ASAP7 libraries hold timing groups on output pins, which are harmless.
suppress_msg 1212

foreach lib $::env(DBS_LIBS) {
  read_liberty $lib
}
read_verilog $::env(DBS_NETLIST)
link_design $top
read_sdc $::env(DBS_SDC)

with_output_to_variable setup_text {
  check_setup -verbose
}
set setup_text [string trim $setup_text]
if {$setup_text ne ""} {
  puts $setup_text
}

proc ps {value} {
  return [format "%.1f" $value]
}

proc plain_name {object} {
  return [string map {"\\" ""} [get_full_name $object]]
}

# The largest transition along a path separates a net that is not buffered
# yet from a deep cone of logic.
proc path_slew {path_end} {
  set slew 0.0
  foreach point [get_property $path_end points] {
    set slew [expr {max($slew, [get_property [get_property $point pin] slew_max])}]
  }
  return $slew
}

# The unit of an endpoint is the first instance named u_* below the top,
# together with the generate scopes above it. Cells of the top itself and
# ports form groups of their own.
proc unit_of {pin} {
  global top
  set name [plain_name $pin]
  set slash [string last "/" $name]
  if {$slash < 0} {
    return "(ports)"
  }
  set scopes [split [string range $name 0 [expr {$slash - 1}]] "."]
  set scopes [lrange $scopes 0 end-1]
  for {set index 0} {$index < [llength $scopes]} {incr index} {
    if {[string match "u_*" [lindex $scopes $index]]} {
      return [join [lrange $scopes 0 $index] "."]
    }
  }
  if {[llength $scopes] > 0} {
    return [lindex $scopes 0]
  }
  return "($top)"
}

# -----------------------------------------------------------------------------
# Cells and area
# -----------------------------------------------------------------------------
set cell_count   0
set flop_count   0
set latch_count  0
set cell_area    0.0
set macro_area   0.0
set macros       {}

foreach cell [get_cells *] {
  set lib_cell [get_property $cell liberty_cell]
  set cell_name [get_name $lib_cell]
  set area [get_property $lib_cell area]
  if {[string match "fake*" $cell_name]} {
    set name [plain_name $cell]
    set wrapper [regsub {\.g_macro\..*$} $name ""]
    set key [list $wrapper $cell_name]
    if {![info exists macro_count($key)]} {
      set macro_count($key) 0
    }
    incr macro_count($key)
    lappend macros [list $name $cell_name $area]
    set macro_area [expr {$macro_area + $area}]
  } else {
    incr cell_count
    set cell_area [expr {$cell_area + $area}]
    if {[string match "DFF*" $cell_name]} {
      incr flop_count
    } elseif {[string match "DHL*" $cell_name] || [string match "DLL*" $cell_name]} {
      incr latch_count
    }
  }
}

# -----------------------------------------------------------------------------
# Area by unit
# -----------------------------------------------------------------------------
# Registers and macros keep their hierarchical names in the flat netlist, while
# the cells that ABC maps are numbered (_123_). A numbered cell is charged to
# the unit of the first named cell that its output reaches. Units are the first
# u_* scope, as in section 3, split at the second u_* scope below it, except
# for the macro tiles of a RAM wrapper.
proc area_scopes {name} {
  global top
  set scopes [lrange [split $name "."] 0 end-1]
  set first [lsearch -glob $scopes "u_*"]
  if {$first < 0} {
    return [list "($top)" ""]
  }
  set unit [join [lrange $scopes 0 $first] "."]
  set rest [lrange $scopes [expr {$first + 1}] end]
  set second [lsearch -glob $rest "u_*"]
  if {$second < 0 || [lsearch -exact [lrange $rest 0 $second] "g_macro"] >= 0} {
    return [list $unit ""]
  }
  return [list $unit [join [lrange $rest 0 $second] "."]]
}

proc first_load {cell} {
  set load ""
  set pins [$cell pin_iterator]
  while {$load eq "" && [$pins has_next]} {
    set pin [$pins next]
    if {![$pin is_driver]} {
      continue
    }
    set net [$pin net]
    if {$net eq "NULL"} {
      continue
    }
    set net_pins [$net pin_iterator]
    while {[$net_pins has_next]} {
      set net_pin [$net_pins next]
      if {[$net_pin is_load]} {
        set load [$net_pin instance]
        break
      }
    }
    $net_pins finish
  }
  $pins finish
  return $load
}

set all_cells [get_cells *]
foreach cell $all_cells {
  set name [plain_name $cell]
  if {![regexp {^_[0-9]+_$} $name]} {
    set owner($name) [area_scopes $name]
  }
}

foreach cell $all_cells {
  set name [plain_name $cell]
  if {[info exists owner($name)]} {
    continue
  }
  set chain {}
  set current $cell
  set current_name $name
  set scopes [list "($top)" ""]
  while {1} {
    lappend chain $current_name
    set load [first_load $current]
    if {$load eq ""} {
      break
    }
    set load_name [plain_name $load]
    if {$load_name eq ""} {
      break
    }
    if {[info exists owner($load_name)]} {
      set scopes $owner($load_name)
      break
    }
    set current $load
    set current_name $load_name
  }
  foreach link $chain {
    set owner($link) $scopes
  }
}

set area_keys {}
foreach cell $all_cells {
  set lib_cell [get_property $cell liberty_cell]
  set cell_name [get_name $lib_cell]
  set area [get_property $lib_cell area]
  lassign $owner([plain_name $cell]) unit part
  set keys [list [list $unit ""]]
  if {$part ne ""} {
    lappend keys [list $unit $part]
  }
  foreach key $keys {
    if {![info exists area_cells($key)]} {
      lappend area_keys $key
      set area_cells($key)      0
      set area_flops($key)      0
      set area_logic($key)      0.0
      set area_macros($key)     0
      set area_macro_area($key) 0.0
    }
  }
  foreach key $keys {
    if {[string match "fake*" $cell_name]} {
      incr area_macros($key)
      set area_macro_area($key) [expr {$area_macro_area($key) + $area}]
    } else {
      incr area_cells($key)
      set area_logic($key) [expr {$area_logic($key) + $area}]
      if {[string match "DFF*" $cell_name]} {
        incr area_flops($key)
      }
    }
  }
}

proc area_total {key} {
  global area_logic area_macro_area
  return [expr {$area_logic($key) + $area_macro_area($key)}]
}

# -----------------------------------------------------------------------------
# Reset paths
# -----------------------------------------------------------------------------
# The reset net is buffered only in placement, so its paths are reported on
# their own and then excluded from the slack of the units.
set reset_ports [get_ports -quiet i_rst_n]
set reset_ends  0
set reset_slack ""
if {[llength $reset_ports] > 0} {
  set reset_paths [find_timing_paths -path_delay max -from $reset_ports \
                     -group_path_count $all_count -endpoint_path_count 1]
  set reset_ends [llength $reset_paths]
  if {$reset_ends > 0} {
    set reset_slack [get_property [lindex $reset_paths 0] slack]
  }
  set_false_path -from $reset_ports
}

# -----------------------------------------------------------------------------
# Setup paths
# -----------------------------------------------------------------------------
set path_ends [find_timing_paths -path_delay max -group_path_count $all_count \
                 -endpoint_path_count 1 -sort_by_slack]

set worst_slack ""
set failing     0
set total_neg   0.0
set units       {}

foreach path_end $path_ends {
  set slack [get_property $path_end slack]
  set endpoint [get_property $path_end endpoint]
  set unit [unit_of $endpoint]
  if {$worst_slack eq "" || $slack < $worst_slack} {
    set worst_slack $slack
  }
  if {$slack < 0} {
    incr failing
    set total_neg [expr {$total_neg + $slack}]
  }
  if {![info exists unit_ends($unit)]} {
    lappend units $unit
    set unit_ends($unit)    0
    set unit_failing($unit) 0
    set unit_logic($unit)   0
    set unit_tns($unit)     0.0
    set unit_worst($unit)   $slack
    set unit_pin($unit)     $endpoint
    set unit_path($unit)    $path_end
  }
  incr unit_ends($unit)
  if {$slack < 0} {
    incr unit_failing($unit)
    set unit_tns($unit) [expr {$unit_tns($unit) + $slack}]
    if {[path_slew $path_end] <= $slew_limit} {
      if {$unit_logic($unit) == 0} {
        set unit_logic_path($unit) $path_end
      }
      incr unit_logic($unit)
    }
  }
  if {$slack < $unit_worst($unit)} {
    set unit_worst($unit) $slack
    set unit_pin($unit)   $endpoint
    set unit_path($unit)  $path_end
  }
}

set units [lsort -command {apply {{a b} {
  global unit_worst
  return [expr {$unit_worst($a) < $unit_worst($b) ? -1 : ($unit_worst($a) > $unit_worst($b))}]
}}} $units]

# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------
set out [open $report_file w]

proc row {label value} {
  upvar out out
  puts $out [format "  %-24s %s" $label $value]
}

proc verdict {slack} {
  if {$slack eq ""} {
    return "no path"
  }
  if {$slack < 0} {
    return "[ps $slack] ps (VIOLATED)"
  }
  return "[ps $slack] ps (met)"
}

puts $out "Synthesis timing of $top at the slow corner (WC), i_clk 2780 ps"
puts $out ""

puts $out "1. Design"
row "Standard cells"        $cell_count
row "Registers"             $flop_count
row "Latches"               $latch_count
row "Macros"                [llength $macros]
row "Standard cell area"    "[format %.2f $cell_area] um2"
row "Macro area"            "[format %.2f $macro_area] um2"
row "Total area"            "[format %.2f [expr {$cell_area + $macro_area}]] um2"
row "Worst setup slack"     [verdict $worst_slack]
row "Failing endpoints"     "$failing of [llength $path_ends]"
row "Total negative slack"  "[ps $total_neg] ps"
if {$setup_text eq ""} {
  row "Constraint check"    "clean"
} else {
  row "Constraint check"    "[llength [split $setup_text "\n"]] lines of check_setup output in sta.log"
}
puts $out ""

puts $out "2. Macros"
if {[llength $macros] == 0} {
  puts $out "  none"
} else {
  set width 8
  foreach key [array names macro_count] {
    set width [expr {max($width, [string length [lindex $key 0]])}]
  }
  puts $out [format "  %-${width}s  %-20s %6s" "Instance" "Cell" "Count"]
  foreach key [lsort -index 0 [array names macro_count]] {
    puts $out [format "  %-${width}s  %-20s %6d" {*}$key $macro_count($key)]
  }
}
puts $out ""

puts $out "3. Units"
set width 4
foreach unit $units {
  set width [expr {max($width, [string length $unit])}]
}
puts $out [format "  %-${width}s %10s %8s %6s %12s %12s %10s" \
             "Unit" "Endpoints" "Failing" "Logic" "Worst (ps)" "TNS (ps)" "Slew (ps)"]
foreach unit $units {
  puts $out [format "  %-${width}s %10d %8d %6d %12.1f %12.1f %10.1f" $unit \
               $unit_ends($unit) $unit_failing($unit) $unit_logic($unit) \
               $unit_worst($unit) $unit_tns($unit) [path_slew $unit_path($unit)]]
}
puts $out "  Logic counts the failing endpoints whose path stays below $slew_limit ps of"
puts $out "  transition, which buffering will not repair."
puts $out ""

puts $out "4. Paths"
set shown [lrange $path_ends 0 [expr {$path_count - 1}]]
set width 10
foreach path_end $shown {
  set width [expr {max($width, [string length [plain_name [get_property $path_end startpoint]]])}]
}
puts $out [format "  %10s %10s  %-${width}s  %s" "Slack (ps)" "Slew (ps)" "Startpoint" "Endpoint"]
foreach path_end $shown {
  puts $out [format "  %10.1f %10.1f  %-${width}s  %s" [get_property $path_end slack] \
               [path_slew $path_end] [plain_name [get_property $path_end startpoint]] \
               [plain_name [get_property $path_end endpoint]]]
}
puts $out "  Slew is the largest transition along the path. Above $slew_limit ps it"
puts $out "  points to a net that placement will buffer rather than to deep logic."
puts $out ""

puts $out "5. Reset"
if {[llength $reset_ports] == 0} {
  puts $out "  The design has no i_rst_n port."
} else {
  row "Endpoints of i_rst_n"  $reset_ends
  row "Worst slack, unbuffered" [verdict $reset_slack]
  puts $out "  These paths are left out of sections 1, 3 and 4 because the"
  puts $out "  reset net is buffered in placement."
}
puts $out ""
puts $out "6. Area"
set area_units {}
foreach key $area_keys {
  if {[lindex $key 1] eq ""} {
    lappend area_units $key
  }
}
set area_units [lsort -command {apply {{a b} {
  set difference [expr {[area_total $b] - [area_total $a]}]
  return [expr {$difference < 0 ? -1 : ($difference > 0)}]
}}} $area_units]
set width 4
foreach key $area_keys {
  set width [expr {max($width, [string length [lindex $key 0]], [string length [lindex $key 1]] + 2)}]
}
puts $out [format "  %-${width}s %9s %9s %12s %7s %12s" \
             "Unit" "Cells" "Registers" "Cells (um2)" "Macros" "Macros (um2)"]
foreach unit_key $area_units {
  set unit [lindex $unit_key 0]
  set rows [list $unit_key]
  set parts {}
  foreach key $area_keys {
    if {[lindex $key 0] eq $unit && [lindex $key 1] ne ""} {
      lappend parts $key
    }
  }
  foreach key [lsort -index 1 -dictionary $parts] {
    lappend rows $key
  }
  foreach key $rows {
    if {[lindex $key 1] eq ""} {
      set label $unit
    } else {
      set label "  [lindex $key 1]"
    }
    puts $out [format "  %-${width}s %9d %9d %12.2f %7d %12.2f" $label $area_cells($key) \
                 $area_flops($key) $area_logic($key) $area_macros($key) $area_macro_area($key)]
  }
}
puts $out "  Indented rows split a unit at its next u_* scope and do not add up to"
puts $out "  it. A numbered cell is charged to the unit of the first named cell that"
puts $out "  its output drives."
close $out

# -----------------------------------------------------------------------------
# Worst path of every unit and every macro
# -----------------------------------------------------------------------------
sta::redirect_file_begin $paths_file
foreach unit $units {
  puts "Unit $unit, worst path"
  report_checks -path_delay max -to $unit_pin($unit) -format full \
    -fields {fanout cap slew} -digits 1
  puts ""
  if {$unit_logic($unit) > 0 && $unit_logic_path($unit) ne $unit_path($unit)} {
    puts "Unit $unit, worst failing path below $slew_limit ps of transition"
    report_checks -path_delay max -to [get_property $unit_logic_path($unit) endpoint] \
      -format full -fields {fanout cap slew} -digits 1
    puts ""
  }
}
puts "Macros"
foreach macro [lsort -index 0 $macros] {
  puts [format "  %-20s %s" [lindex $macro 1] [lindex $macro 0]]
}
sta::redirect_file_end
