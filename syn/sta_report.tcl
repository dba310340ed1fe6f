# ============================================================================
# sta_report.tcl : slow-corner timing of the synthesized netlist
# ============================================================================
# Wires are not yet placed, so this is the synthesis estimate with ideal clocks.

set platform $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
foreach lib [concat \
    [glob $platform/asap7sc7p5t_{AO,INVBUF,OA,SIMPLE,SEQ}_RVT_SS_nldm_*.lib*] \
    [list $platform/fakeram7_2048x39.lib $platform/fakeram7_256x256.lib \
          $platform/fakeregfile_128x64.lib]] {
  read_liberty $lib
}

read_verilog $::env(ASL_NETLIST)
link_design asl_top
read_sdc syn/constraints.sdc

# The reset nets are not yet buffered, so their recovery, removal and
# clock-gate enable paths carry the unbuffered fan-out of each unit's reset
# stage and show what the reset trees must make up at placement.
set sta_recovery_removal_checks_enabled 1

# ---------------------------------------------------------------- setup
report_checks -path_delay max -path_group clk -group_path_count 30 -format end
report_checks -path_delay max -path_group clk -group_path_count 3 -fields {slew cap fanout}
report_worst_slack -max
report_tns

# The unbuffered reset nets lead the list above, so the worst endpoint whose
# worst path starts elsewhere is printed as the data-path estimate.
set data_worst ""
foreach path_end [find_timing_paths -path_delay max -path_group clk \
                    -group_path_count 5000 -endpoint_path_count 1] {
  set start [get_full_name [get_property $path_end startpoint]]
  if { ![string match u_rst_sync* $start] && ![string match *u_rst_pipe_* $start] } {
    set data_worst [format "data setup worst slack %.3f from %s to %s" \
      [expr { [$path_end slack] * 1e12 }] $start [get_full_name [get_property $path_end endpoint]]]
    break
  }
}
if { $data_worst eq "" } {
  error "no setup path outside the reset nets among the 5,000 worst endpoints"
}
puts $data_worst

# ---------------------------------------------------------------- reset release
# Path ends die with the next search, so each slack is read at once.
foreach {role delay} {recovery max removal min} {
  set worst [find_timing_paths -path_delay $delay -path_group asynchronous -group_path_count 1]
  if { [llength $worst] == 0 } {
    error "no $role check found, the reset release is not timed"
  }
  set worst_slack($role) [expr { [[lindex $worst 0] slack] * 1e12 }]
}
report_checks -path_delay max -path_group asynchronous -group_path_count 10 -format end
report_checks -path_delay min -path_group asynchronous -group_path_count 10 -format end
puts [format "recovery worst slack %.3f" $worst_slack(recovery)]
puts [format "removal worst slack %.3f" $worst_slack(removal)]
