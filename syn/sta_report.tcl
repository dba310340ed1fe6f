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

# Reset is not buffered before placement, so only the clocked data paths are
# reported here, and the reset synchronizer's fan-out (about 6,600 pins, also
# into clock-gate enables) is left to the reset tree built at placement.
set_false_path -from [get_cells u_rst_sync*]
report_checks -path_delay max -path_group clk -group_path_count 30 -format end
report_checks -path_delay max -path_group clk -group_path_count 3 -fields {slew cap fanout}
report_worst_slack -max
report_tns
