# ============================================================================
# constraints.sdc : clock and port timing for asl_top
# ============================================================================
# ASAP7 libraries are in picoseconds.

set clk_period   3125
set in_max       800
set in_min       50
set out_max      800
set out_min      -50

# A part whose ports face its parent's own flops rather than a sibling unit
# takes its maximum port delays from config.mk (ASL_PORT_DELAY, input then
# output, in ps).
if {[info exists ::env(ASL_PORT_DELAY)] && [llength $::env(ASL_PORT_DELAY)] == 2} {
  lassign $::env(ASL_PORT_DELAY) in_max out_max
}

create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# ---------------------------------------------------------------- data ports
# Reset is asynchronous and released through the synchronizer, so it is not timed here.
set data_inputs [lsearch -all -inline -not -exact [all_inputs] [get_ports clk]]
set data_inputs [lsearch -all -inline -not -exact $data_inputs [get_ports rst_n]]
set_input_delay  -max $in_max  -clock clk $data_inputs
set_input_delay  -min $in_min  -clock clk $data_inputs
set_output_delay -max $out_max -clock clk [all_outputs]
set_output_delay -min $out_min -clock clk [all_outputs]
set_false_path -from [get_ports rst_n]

set_load 2 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs

# ---------------------------------------------------------------- unit tops
# In a unit run the ports face flops of sibling units on the same clock
# tree. Port delays are therefore taken from one of the unit's register clock
# pins, so that after clock tree synthesis both ends carry the insertion
# delay. Without this, every input that goes straight to a flop fails hold
# by the whole insertion delay. An output's minimum delay is the hold time of
# the receiving flop (about 12 ps) rather than the block's 50 ps.
set unit_out_min -15

# A combinational part (asl_fbtx_pick, asl_ctb_decode) has no clk port and
# no register, so clk is a virtual clock and the block's port delays stand.
set unit_registers [all_registers -clock_pins]

if {[info exists ::env(DESIGN_NAME)] && $::env(DESIGN_NAME) ne "asl_top" \
    && [llength $unit_registers] > 0} {
  set reference [lindex $unit_registers 0]
  set_input_delay  -max $in_max       -clock clk -reference_pin $reference $data_inputs
  set_input_delay  -min $in_min       -clock clk -reference_pin $reference $data_inputs
  set_output_delay -max $out_max      -clock clk -reference_pin $reference [all_outputs]
  set_output_delay -min $unit_out_min -clock clk -reference_pin $reference [all_outputs]
}
