# ============================================================================
# timing_report.tcl : slow-corner timing after placement and repair_design
# ============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 3_4_place_resized.odb 2_floorplan.sdc
estimate_parasitics -placement

# Reset is kept out of data timing. The synchronizer output is the reset net
# of every unit and is only timed once the reset tree is built with the clock
# tree; until then its recovery and removal checks and its load on clock-gate
# enables would bury the data paths.
set reset_cells [get_cells u_rst_sync*]
if { [llength $reset_cells] == 0 } {
  error "reset synchronizer cells u_rst_sync* not found"
}
set_false_path -from $reset_cells

set corner  WC
set digits  3

# ---------------------------------------------------------------- summary
puts "\n== Slow corner ($corner), placement parasitics, ideal clock"
report_worst_slack -max -digits $digits
report_tns -digits $digits
report_design_area

# ---------------------------------------------------------------- endpoints
puts "\n== 30 worst endpoints"
report_checks -path_delay max -corner $corner -group_path_count 30 \
  -endpoint_path_count 1 -format end -digits $digits

# ---------------------------------------------------------------- full paths
puts "\n== 5 worst paths"
report_checks -path_delay max -corner $corner -group_path_count 5 \
  -endpoint_path_count 1 -fields {slew cap fanout input_pin} -digits $digits

# ---------------------------------------------------------------- per unit
# Failing endpoints and worst slack, grouped by the unit instance (the first
# u_ name in the path, so that generate scopes and lane copies fold together)
# of the start point and of the end point.
proc unit_of { pin_name } {
  if { [regexp {(?:^|[/.])(u_[A-Za-z0-9_]+)} $pin_name match unit] } {
    return $unit
  }
  return "(top)"
}

# Each pair keeps its endpoint count, worst slack and the pins of its worst
# path, in the caller's arrays count, worst and worst_pins.
proc group_by_units { paths } {
  upvar count count worst worst worst_pins worst_pins
  foreach path $paths {
    set slack [get_property $path slack]
    set start [get_property $path startpoint]
    set end   [get_property $path endpoint]
    set key   "[unit_of [get_full_name $start]] -> [unit_of [get_full_name $end]]"
    if { ![info exists count($key)] } {
      set count($key) 0
      set worst($key) $slack
    }
    incr count($key)
    if { $slack <= $worst($key) } {
      set worst($key) $slack
      set worst_pins($key) [list $start $end]
    }
  }
  return [lsort -command {apply {{a b} {
    upvar #0 worst worst
    expr { $worst($a) < $worst($b) ? -1 : ($worst($a) > $worst($b) ? 1 : 0) }
  }}} [array names count]]
}

proc print_units { keys count_name worst_name } {
  upvar $count_name count $worst_name worst
  puts [format "%-48s %9s %12s" "start -> end" "endpoints" "worst (ps)"]
  foreach key $keys {
    puts [format "%-48s %9d %12.3f" $key $count($key) $worst($key)]
  }
}

set paths [find_timing_paths -path_delay max -corner $corner \
  -group_path_count 1000000 -endpoint_path_count 1 -slack_max 0]
array set count {}
array set worst {}
array set worst_pins {}
set keys [group_by_units $paths]

puts "\n== Failing endpoints by start and end unit"
print_units $keys count worst

set failing [llength $paths]

# ---------------------------------------------------------------- unit pairs
# Path ends die with the next search, so only their pins are kept.
puts "\n== Worst path of the 10 worst unit pairs"
foreach key [lrange $keys 0 9] {
  lassign $worst_pins($key) start end
  puts "\n-- $key"
  report_checks -path_delay max -corner $corner -from $start -to $end \
    -fields {slew cap fanout} -digits $digits
}

# ---------------------------------------------------------------- near misses
# Endpoints that pass by less than 150 ps, to show the next families.
set near_paths [find_timing_paths -path_delay max -corner $corner \
  -group_path_count 1000000 -endpoint_path_count 1 -slack_max 150]
array unset count
array unset worst
array unset worst_pins
array set count {}
array set worst {}
array set worst_pins {}
set near_keys [group_by_units $near_paths]
puts "\n== Endpoints under 150 ps slack by start and end unit"
print_units $near_keys count worst

puts "\nfailing endpoints: $failing"
