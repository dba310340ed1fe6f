# ============================================================================
# pnr_hold.tcl : second hold repair after clock tree synthesis
# ============================================================================
# Sourced by the flow as POST_CTS_TCL when config.mk sets ASL_HOLD_REPAIR
# (hold margin in ps, the buffer cap in percent of the cells and an optional
# hold uncertainty in ps at the RAM macro clock pins). The flow's own repair
# before it runs at HOLD_SLACK_MARGIN and the default cap.

lassign $::env(ASL_HOLD_REPAIR) hold_margin buffer_percent macro_uncertainty

# ---------------------------------------------------------------- macro clock pins
# A third value (ps) replaces the SDC's hold uncertainty at the RAM macro
# clock pins for this repair only. Routing moves those pins later than the
# register clock pins, which the placement estimate does not show, so the
# macro inputs get the buffers that the shift needs.
set macro_clocks {}
if { $macro_uncertainty ne "" } {
  foreach cell [get_cells -hierarchical -filter "ref_name =~ fakeram*"] {
    lappend macro_clocks [get_pins [get_full_name $cell]/clk]
  }
  if { [llength $macro_clocks] == 0 } {
    error "no RAM macro clock pin found for the macro hold uncertainty"
  }
  set_clock_uncertainty -hold $macro_uncertainty $macro_clocks
  puts "hold uncertainty $macro_uncertainty ps at [llength $macro_clocks] macro clock pins"
}

# ---------------------------------------------------------------- repair
log_cmd estimate_parasitics -placement
report_worst_slack -min -digits 1
log_cmd repair_timing -hold -hold_margin $hold_margin \
  -max_buffer_percent $buffer_percent -verbose

if { [llength $macro_clocks] > 0 } {
  unset_clock_uncertainty -hold $macro_clocks
}

# ---------------------------------------------------------------- legalize
set result [catch { detailed_placement } msg]
if { $result != 0 } {
  save_progress 4_1_error
  error "Detailed placement failed after the second hold repair: $msg"
}
check_placement -verbose

log_cmd estimate_parasitics -placement
report_worst_slack -min -digits 1
report_worst_slack -max -digits 1
