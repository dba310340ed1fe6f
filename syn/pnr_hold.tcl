# ============================================================================
# pnr_hold.tcl : second hold repair after clock tree synthesis
# ============================================================================
# Sourced by the flow as POST_CTS_TCL when config.mk sets ASL_HOLD_REPAIR
# (hold margin in ps, then the buffer cap in percent of the cells). The
# flow's own repair before it runs at HOLD_SLACK_MARGIN and the default cap.

lassign $::env(ASL_HOLD_REPAIR) hold_margin buffer_percent

# ---------------------------------------------------------------- repair
log_cmd estimate_parasitics -placement
report_worst_slack -min -digits 1
log_cmd repair_timing -hold -hold_margin $hold_margin \
  -max_buffer_percent $buffer_percent -verbose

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
