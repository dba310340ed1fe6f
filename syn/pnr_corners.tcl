# ============================================================================
# pnr_corners.tcl : routed timing, routing, power and macro clock shift
# ============================================================================
# Run by the flow's "run" target, so its environment names the run's folders.
# Every line written to the report is a tagged record for syn/pnr_table.py.

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set sta_recovery_removal_checks_enabled 1
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

set report_file $::env(REPORTS_DIR)/7_corners.rpt
set report [open $report_file w]
set block [ord::get_db_block]

# ---------------------------------------------------------------- cells
set std_cells 0
set macros    0
set physical  0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [$master isBlock] } {
    incr macros
  } elseif { [$master isCoreAutoPlaceable] && ![$master isFiller] \
             && [$master getType] ne "CORE_WELLTAP" } {
    incr std_cells
  } else {
    incr physical
  }
}
puts $report [format "cells     %d" $std_cells]
puts $report [format "macros    %d" $macros]
puts $report [format "physical  %d" $physical]

set core_area 0.0
set cell_area 0.0
set dbu [$block getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [$master isFiller] || [$master getType] eq "CORE_WELLTAP" } {
    continue
  }
  set cell_area [expr { $cell_area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu }]
}
set core [$block getCoreArea]
set core_area [expr { double([$core dx]) * [$core dy] / $dbu / $dbu }]
puts $report [format "area_um2  %.1f" $cell_area]
puts $report [format "core_um2  %.1f" $core_area]

# ---------------------------------------------------------------- routing
# A signal net with two or more pins and no routed wire is unrouted.
set routed   0
set unrouted 0
foreach net [$block getNets] {
  if { [$net getSigType] ne "SIGNAL" && [$net getSigType] ne "CLOCK" } {
    continue
  }
  set pins [expr { [llength [$net getITerms]] + [llength [$net getBTerms]] }]
  if { $pins < 2 } {
    continue
  }
  if { [$net getWire] eq "NULL" } {
    incr unrouted
  } else {
    incr routed
  }
}
puts $report [format "nets_routed    %d" $routed]
puts $report [format "nets_unrouted  %d" $unrouted]

# ---------------------------------------------------------------- timing
# The scene queries return seconds.
foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  set setup_ws  [sta::worst_slack_scene $scene max]
  set setup_tns [sta::total_negative_slack_scene_cmd $scene max]
  set hold_ws   [sta::worst_slack_scene $scene min]
  set hold_tns  [sta::total_negative_slack_scene_cmd $scene min]
  puts $report [format "timing %s setup_ws_ps %.3f setup_tns_ps %.3f hold_ws_ps %.3f hold_tns_ps %.3f" \
    $corner [expr { $setup_ws * 1e12 }] [expr { $setup_tns * 1e12 }] \
    [expr { $hold_ws * 1e12 }] [expr { $hold_tns * 1e12 }]]
}

# ---------------------------------------------------------------- reset release
# Recovery and removal at every asynchronous flop pin, from the worst path
# of each endpoint. A run whose flops have asynchronous pins but no such
# check stops here, so that no table reads an untimed release as a pass.
# Path ends die with the next search, so each one is read at once.
set async_pins [llength [all_registers -async_pins]]
foreach corner $::env(CORNERS) {
  if { $async_pins == 0 } {
    puts $report "reset $corner async_pins 0"
    continue
  }
  set fields {}
  foreach {role delay} {recovery max removal min} {
    set endpoints 0
    set worst     ""
    set tns       0.0
    foreach path_end [find_timing_paths -path_delay $delay -path_group asynchronous \
                        -scenes $corner -group_path_count 1000000 -endpoint_path_count 1] {
      set slack [expr { [$path_end slack] * 1e12 }]
      incr endpoints
      if { $worst eq "" || $slack < $worst } {
        set worst $slack
      }
      if { $slack < 0 } {
        set tns [expr { $tns + $slack }]
      }
    }
    if { $endpoints == 0 } {
      close $report
      error "no $role check at $corner for $async_pins asynchronous pins"
    }
    lappend fields [format "%s_endpoints %d %s_ws_ps %.3f %s_tns_ps %.3f" \
      $role $endpoints $role $worst $role $tns]
  }
  puts $report "reset $corner async_pins $async_pins [join $fields { }]"
}

# ---------------------------------------------------------------- power
# Activity is the tool default, 0.1 toggles a cycle on inputs, propagated.
foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  set power [sta::design_power $scene]
  puts $report [format "power %s internal_w %.6e switching_w %.6e leakage_w %.6e total_w %.6e" \
    $corner [lindex $power 0] [lindex $power 1] [lindex $power 2] [lindex $power 3]]
}

# ---------------------------------------------------------------- macro clock
# Routing moves the macro clock pins against the register clock pins, and the
# placement estimate after CTS does not show it. Each arrival is the BC
# capture clock of the worst hold path at a data pin. A sink with no timed
# hold path gets a record of its own.
proc asl_capture_clock_bc { pins } {
  set arrivals {}
  if { [llength $pins] == 0 } {
    return $arrivals
  }
  foreach path_end [find_timing_paths -to $pins -path_delay min -scenes BC \
                      -group_path_count [llength $pins] -endpoint_path_count 1] {
    lappend arrivals [expr { [[$path_end target_clk_path] arrival] * 1e12 }]
  }
  return $arrivals
}

proc asl_record { report line } {
  puts $report $line
  puts $line
}

if { $macros > 0 } {
  # Macro clock pins, split from all_registers by master
  set macro_clock_pins [dict create]
  foreach pin [all_registers -clock_pins] {
    set inst [sta::sta_to_db_inst [get_cells -of_objects $pin]]
    if { [[$inst getMaster] isBlock] } {
      dict lappend macro_clock_pins [$inst getName] $pin
    }
  }

  # Register data pins
  set register_inputs {}
  foreach pin [all_registers -edge_triggered -data_pins] {
    set cell [get_cells -of_objects $pin]
    if { ![[[sta::sta_to_db_inst $cell] getMaster] isBlock] } {
      lappend register_inputs $pin
    }
  }

  set arrivals      [asl_capture_clock_bc $register_inputs]
  set register_mean ""
  if { [llength $register_inputs] == 0 } {
    asl_record $report "clock_bc registers none"
  } elseif { [llength $arrivals] == 0 } {
    asl_record $report "clock_bc registers no_hold_path"
  } else {
    set register_mean [expr { [tcl::mathop::+ {*}$arrivals] / [llength $arrivals] }]
    asl_record $report [format "clock_bc registers pins %d of %d min_ps %.1f mean_ps %.1f max_ps %.1f" \
      [llength $arrivals] [llength $register_inputs] \
      [tcl::mathfunc::min {*}$arrivals] $register_mean [tcl::mathfunc::max {*}$arrivals]]
  }

  # One record a macro
  foreach inst [$block getInsts] {
    if { ![[$inst getMaster] isBlock] } {
      continue
    }
    set name [$inst getName]
    if { ![dict exists $macro_clock_pins $name] } {
      asl_record $report "clock_bc macro $name no_clock_pin"
      continue
    }
    set clock_pins [dict get $macro_clock_pins $name]
    set data_pins  {}
    foreach input [get_pins -of_objects [get_cells -of_objects [lindex $clock_pins 0]] \
                     -filter "direction == input"] {
      if { [lsearch -exact $clock_pins $input] < 0 } {
        lappend data_pins $input
      }
    }
    set clock_pin [get_full_name [lindex $clock_pins 0]]
    set arrivals  [asl_capture_clock_bc $data_pins]
    if { [llength $arrivals] == 0 } {
      asl_record $report "clock_bc macro $clock_pin no_hold_path"
      continue
    }
    set arrival [tcl::mathfunc::max {*}$arrivals]
    if { $register_mean eq "" } {
      asl_record $report [format "clock_bc macro %s clk_ps %.1f" $clock_pin $arrival]
    } else {
      asl_record $report [format "clock_bc macro %s clk_ps %.1f shift_ps %.1f" \
        $clock_pin $arrival [expr { $arrival - $register_mean }]]
    }
  }
}

close $report
puts "wrote $report_file"
