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

report_checks -path_delay max -group_path_count 20 -format end
report_checks -path_delay max -group_path_count 5 -fields {slew cap fanout}
report_wns
report_tns
