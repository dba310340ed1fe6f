# ============================================================================
# timing_report.tcl : slow-corner timing after placement and repair_design
# ============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 3_4_place_resized.odb 2_floorplan.sdc
estimate_parasitics -placement

# Recovery and removal are checked at every flop that the synchronized
# reset releases. The run stops if the tool has them switched off or finds
# none, because the release would then go untimed. The synchronizer drives
# one stage flop a unit (u_rst_pipe_*), and each stage drives its unit.
set sta_recovery_removal_checks_enabled 1
set sync_cells [get_cells u_rst_sync*]
if { [llength $sync_cells] == 0 } {
  error "reset synchronizer cells u_rst_sync* not found"
}
set stage_cells [get_cells *u_rst_pipe_*]
if { [llength $stage_cells] == 0 } {
  set stage_cells [get_cells -hierarchical *u_rst_pipe_*]
}
if { [llength $stage_cells] == 0 } {
  error "reset stage cells *u_rst_pipe_* not found"
}

set corner  WC
set digits  3

# ---------------------------------------------------------------- summary
# Slacks (ps) of the worst path to each endpoint of one check role. Only
# recovery and removal, and paths from given cells, list every endpoint.
# Setup and hold list the failing ones and the worst of each path group,
# because every endpoint of the block would take too long.
proc role_slacks { corner delay role from } {
  set options [list -path_delay $delay -corner $corner -endpoint_path_count 1]
  if { [llength $from] > 0 } {
    lappend options -from $from
  }
  if { $role eq "recovery" || $role eq "removal" } {
    lappend options -path_group asynchronous
  }
  if { [llength $from] > 0 || $role eq "recovery" || $role eq "removal" } {
    set searches [list [concat $options -group_path_count 1000000]]
  } else {
    set searches [list [concat $options -group_path_count 1] \
                    [concat $options -group_path_count 1000000 -slack_max 0]]
  }
  set slacks [dict create]
  foreach search $searches {
    foreach path_end [find_timing_paths {*}$search] {
      # Output delays and clock-gate enables add a word, as in "output setup"
      if { [lindex [$path_end check_role] end] eq $role } {
        dict set slacks [get_full_name [$path_end pin]] [expr { [$path_end slack] * 1e12 }]
      }
    }
  }
  return [dict values $slacks]
}

proc print_roles { title corner roles from } {
  upvar role_counts role_counts
  puts "\n== $title"
  puts [format "%-10s %10s %12s %9s %14s" "check" "endpoints" "worst (ps)" "failing" "TNS (ps)"]
  foreach {role delay} $roles {
    set slacks [role_slacks $corner $delay $role $from]
    set role_counts($role) [llength $slacks]
    if { [llength $slacks] == 0 } {
      puts [format "%-10s %10s %12s %9s %14s" $role 0 "none" "-" "-"]
      continue
    }
    set failing 0
    set tns     0.0
    foreach slack $slacks {
      if { $slack < 0 } {
        incr failing
        set tns [expr { $tns + $slack }]
      }
    }
    if { [llength $from] == 0 && ($role eq "setup" || $role eq "hold") } {
      set endpoints "-"
    } else {
      set endpoints [llength $slacks]
    }
    puts [format "%-10s %10s %12.3f %9d %14.3f" $role $endpoints \
      [tcl::mathfunc::min {*}$slacks] $failing $tns]
  }
}

puts "\n== Slow corner ($corner), placement parasitics, ideal clock"
report_worst_slack -max -digits $digits
report_tns -digits $digits
report_design_area

set check_roles {setup max hold min recovery max removal min}
print_roles "Worst slack by check" $corner $check_roles {}
foreach role {recovery removal} {
  if { $role_counts($role) == 0 } {
    error "no $role check found, the reset release is not timed"
  }
}
puts "\nreset stage cells: [llength $stage_cells]"
print_roles "Paths from the reset synchronizer by check" $corner $check_roles $sync_cells
print_roles "Paths from the unit reset stages by check" $corner $check_roles $stage_cells

# ---------------------------------------------------------------- reset release
puts "\n== 20 worst recovery endpoints"
report_checks -path_delay max -corner $corner -path_group asynchronous \
  -group_path_count 20 -endpoint_path_count 1 -format end -digits $digits
puts "\n== 20 worst removal endpoints"
report_checks -path_delay min -corner $corner -path_group asynchronous \
  -group_path_count 20 -endpoint_path_count 1 -format end -digits $digits
puts "\n== Worst recovery path"
report_checks -path_delay max -corner $corner -path_group asynchronous \
  -fields {slew cap fanout} -digits $digits
puts "\n== Worst removal path"
report_checks -path_delay min -corner $corner -path_group asynchronous \
  -fields {slew cap fanout} -digits $digits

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

set removal_paths [find_timing_paths -path_delay min -corner $corner -path_group asynchronous \
  -group_path_count 1000000 -endpoint_path_count 1 -slack_max 0]
puts "\nfailing removal endpoints: [llength $removal_paths]"
puts "failing endpoints: $failing"
