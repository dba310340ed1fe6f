# ============================================================================
# pnr_corners.tcl : routed timing, routing and power of one layout run
# ============================================================================
# Run by the flow's "run" target, so its environment names the run's folders.
# Every line written to the report is a tagged record for syn/pnr_table.py.

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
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

# ---------------------------------------------------------------- power
# Activity is the tool default, 0.1 toggles a cycle on inputs, propagated.
foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  set power [sta::design_power $scene]
  puts $report [format "power %s internal_w %.6e switching_w %.6e leakage_w %.6e total_w %.6e" \
    $corner [lindex $power 0] [lindex $power 1] [lindex $power 2] [lindex $power 3]]
}

close $report
puts "wrote $report_file"
