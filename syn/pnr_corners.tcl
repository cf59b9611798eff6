# =============================================================================
# pnr_corners.tcl
# Setup and hold slack of a routed unit per corner
# =============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

if {![file exists $::env(RESULTS_DIR)/6_final.spef]} {
  puts "pnr_corners: no 6_final.spef in $::env(RESULTS_DIR)"
  exit 1
}
read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]

# -----------------------------------------------------------------------------
# Worst and total negative slack
# -----------------------------------------------------------------------------
# Paths are collected one per endpoint, so the sum of the negative slacks is
# the total negative slack of the corner.
proc corner_slack {corner delay} {
  set worst ""
  set total 0.0
  set paths [find_timing_paths -path_delay $delay -scenes $corner \
    -group_path_count 1000000 -endpoint_path_count 1 -sort_by_slack]
  foreach path $paths {
    set slack [get_property $path slack]
    if {$worst eq "" || $slack < $worst} {
      set worst $slack
    }
    if {$slack < 0} {
      set total [expr {$total + $slack}]
    }
  }
  if {$worst eq ""} {
    return "none none"
  }
  return [format "%.1f %.1f" $worst $total]
}

# -----------------------------------------------------------------------------
# Unrouted signal nets
# -----------------------------------------------------------------------------
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}

set out [open $::env(DBS_CORNER_REPORT) w]
foreach corner $::env(CORNERS) {
  puts $out "corner $corner setup [corner_slack $corner max] hold [corner_slack $corner min]"
}
puts $out "unrouted $unrouted"
close $out
exit 0
