# ============================================================================
# pnr_power.tcl : T3 power of the block netlist from simulated activity
# ============================================================================
# Typical corner. The netlist is unplaced, so net capacitance is pin load
# only and the clock tree is ideal.

set platform $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
foreach lib [concat \
    [glob $platform/asap7sc7p5t_{AO,INVBUF,OA,SIMPLE}_RVT_TT_nldm_*.lib.gz] \
    [glob $platform/asap7sc7p5t_SEQ_RVT_TT_nldm_*.lib] \
    [list $platform/fakeram7_2048x39.lib $platform/fakeram7_256x256.lib \
          $platform/fakeregfile_128x64.lib]] {
  read_liberty $lib
}

read_verilog $::env(ASL_NETLIST)
link_design asl_top
read_sdc syn/constraints.sdc

read_saif -scope $::env(ASL_SAIF_SCOPE) $::env(ASL_SAIF)
report_activity_annotation
report_power
