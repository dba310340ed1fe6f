# ============================================================================
# power_t3.tcl : typical-corner power from mapped T3 activity
# ============================================================================
# The netlist is unplaced, so net capacitance is pin load only and the clock
# is ideal. Pins that the activity file leaves out take activity propagated
# from the annotated pins through each cell's function.

set top asl_top
if {[info exists ::env(ASL_TOP)]} {
  set top $::env(ASL_TOP)
}

set platform $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
foreach lib [concat \
    [glob $platform/asap7sc7p5t_{AO,INVBUF,OA,SIMPLE}_RVT_TT_nldm_*.lib.gz] \
    [glob $platform/asap7sc7p5t_SEQ_RVT_TT_nldm_*.lib] \
    [list $platform/fakeram7_2048x39.lib $platform/fakeram7_256x256.lib \
          $platform/fakeregfile_128x64.lib]] {
  read_liberty $lib
}

read_verilog $::env(ASL_NETLIST)
link_design $top
read_sdc syn/constraints.sdc
read_saif -scope $top $::env(ASL_SAIF)

# ---------------------------------------------------------------- cells
set cells  [get_cells -hierarchical -filter "is_hierarchical == 0" *]
set macros [get_cells -hierarchical -filter "ref_name =~ fake*" *]
puts "cells: [llength $cells] leaf cells, [llength [all_registers]] registers, [llength $macros] macros"

# ---------------------------------------------------------------- annotation
puts "annotation:"
report_activity_annotation

# ---------------------------------------------------------------- power
puts "power:"
report_power
puts "macro power:"
report_power -instances $macros
puts "end of report"
