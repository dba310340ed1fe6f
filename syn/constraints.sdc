# ============================================================================
# constraints.sdc : clock and port timing for asl_top
# ============================================================================
# ASAP7 libraries are in picoseconds.

set clk_period      3125
set clk_uncertainty 50
set in_max          800
set in_min          50
set out_max         800
set out_min         -50

# A part whose ports face its parent's own flops rather than a sibling unit
# takes its maximum port delays from config.mk (ASL_PORT_DELAY, input then
# output, in ps).
if {[info exists ::env(ASL_PORT_DELAY)] && [llength $::env(ASL_PORT_DELAY)] == 2} {
  lassign $::env(ASL_PORT_DELAY) in_max out_max
}

create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty $clk_uncertainty [get_clocks clk]

# ---------------------------------------------------------------- data ports
set block_run [expr { ![info exists ::env(DESIGN_NAME)] || $::env(DESIGN_NAME) eq "asl_top" }]

# The chip's rst_n is asynchronous and reaches only u_rst_sync, whose
# release is timed from its own flops, so this one path is false. Inside the
# block every unit's rst_n is the output of its own reset stage, a flop that
# the synchronizer clears, and a unit, part or parent run times it as a data
# input (see the unit budgets below).
set data_inputs [lsearch -all -inline -not -exact [all_inputs] [get_ports clk]]
if { $block_run } {
  set data_inputs [lsearch -all -inline -not -exact $data_inputs [get_ports rst_n]]
  set_false_path -from [get_ports rst_n]
}
set_input_delay  -max $in_max  -clock clk $data_inputs
set_input_delay  -min $in_min  -clock clk $data_inputs
set_output_delay -max $out_max -clock clk [all_outputs]
set_output_delay -min $out_min -clock clk [all_outputs]

set_load 2 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs

# ---------------------------------------------------------------- unit budgets
# A signal between two units has one period less the uncertainty (3,075 ps)
# from the sender's clock to the receiver's flop, and the sender's output
# delay and the receiver's input delay must share it. syn/port_budget.py
# classes every unit port from the RTL (reg, an output straight from a flop
# Q, flop, an input that reaches flop D pins only, or logic) and writes the
# delay of each port into syn/port_budget.tcl from the values below. Rerun it
# after every RTL change on a unit boundary.
#
# A registered output reaches its pin within reg_launch (clock-to-Q and the
# route inside the sender), so its output delay is the rest of the period
# and its receivers take reg_launch plus unit_wire as input delay.
set reg_launch      400
# A flop-only input reaches its flop within flop_capture (route and setup),
# so its input delay is the rest of the period and a sender with logic takes
# flop_capture plus unit_wire as output delay.
set flop_capture    400
# The route between two units in the block, which no unit run sees. It is
# added to every pairing, so a split adds up to 3,275 ps.
set unit_wire       200
# A flop's clock-to-Q at BC is at least 34 ps, so every unit output holds
# for 30 ps after the clock without a hold buffer, and the receiver takes
# exactly those 30 ps as its minimum input delay. The receiver's run then
# carries the hold uncertainty of the path. The sender's run checks only
# that its outputs hold for those 30 ps, which with the 50 ps uncertainty
# is a minimum output delay of +20 ps; at -30 ps both runs would add hold
# buffers for the same uncertainty on one path.
set unit_in_min     30
set unit_out_min    20
# A path from a unit input through gates to a unit output must keep at
# least this much inside the unit.
set unit_through    300

# The rst_n of every unit, part and parent is the output of the unit's reset
# stage in asl_top, a flop placed beside the unit, and a tree inside the unit
# spreads it to the unit's flops, clock-gate enables and pick_ready. No unit
# run sees the stage or the tree's wire out of the unit, and the largest
# unit (asl_sel, over 5,000 reset flops in two tiles) spans much of the
# block, so the maximum input delay stays reg_launch for the flop plus
# reset_tree for a buffered net of that reach. Its minimum is unit_in_min,
# the flop's BC clock-to-Q with no credit for the tree, so removal is checked
# as strictly as hold.
set reset_tree      800

# Connections with logic on both sides, each split between the sender's
# output delay and the receiver's input delay (ps). The sender's own share
# is the period less its output delay, and the receiver's the period less
# its input delay. Unless a reason is given, the sender keeps 1,475 ps and
# the receiver 1,400 ps.
#
# The timebase, init and window flags leave asl_age through a few gates
# after a flop, and csr_flush, csr_quantum and csr_gap reach them through the
# same gates, so asl_age keeps 1,200 ps (600 ps after its inputs arrive) and
# the receiver 1,675 ps.
#
# The lane passes the s3 register of asl_hash to the flowlet unit as
# lane_index_s3 without a gate, so the lane output has no flop of its own
# behind it and the link stays a split. The flowlet unit fans the index out
# into its compares and sweeper rows and keeps 1,875 ps. The lane's 1,000 ps
# leave 400 ps for the wire from hash_h0_s3 across the lane.
#
#  sender.port                  receiver.port                out  in
set port_splits {
  {asl_age.age_init_busy         asl_csr.age_init_busy        1875 1400}
  {asl_age.age_init_busy         asl_lane.age_init_busy       1875 1400}
  {asl_age.age_now_q             asl_flt.age_now_q            1875 1400}
  {asl_age.age_now_q             asl_lane.age_now_q           1875 1400}
  {asl_age.age_seed_load         asl_hash.age_seed_load       1875 1400}
  {asl_age.age_window            asl_csr.age_window           1875 1400}
  {asl_age.age_window            asl_lane.age_window          1875 1400}
  {asl_age.age_seed_load         asl_gap.age_seed_load        1875 1400}
  {asl_age.age_tbl_clear         asl_skew.age_tbl_clear       1875 1400}
  {asl_age.age_win_step          asl_gap.age_win_step         1875 1400}
  {asl_csr.csr_shift_change      asl_gap.csr_shift_change     1600 1675}
  {asl_chg.chg_commit_busy       asl_csr.chg_commit_busy      1600 1675}
  {asl_chg.chg_win_ack           asl_csr.chg_win_ack          1600 1675}
  {asl_ctb.ctb_row_s10           asl_sel.ctb_row_s10          1600 1675}
  {asl_ctb.ctb_tl_rd_data        asl_fbtx.ctb_tl_rd_data      1600 1675}
  {asl_ctb.ctb_tl_rd_ptr         asl_fbtx.ctb_tl_rd_ptr       1600 1675}
  {asl_dre.dre_metric            asl_fbtx.dre_metric          1600 1675}
  {asl_dre.dre_metric            asl_sel.dre_metric           1600 1675}
  {asl_fbtx.fbtx_tl_clr_metric   asl_ctb.fbtx_tl_clr_metric   1600 1675}
  {asl_fbtx.fbtx_tl_clr_par      asl_ctb.fbtx_tl_clr_par      1600 1675}
  {asl_fbtx.fbtx_tl_clr_valid    asl_ctb.fbtx_tl_clr_valid    1600 1675}
  {asl_fbtx.fbtx_tl_pend_clr     asl_ctb.fbtx_tl_pend_clr     1600 1675}
  {asl_fbtx.fbtx_tl_ptr_row      asl_ctb.fbtx_tl_ptr_row      1600 1675}
  {asl_fbtx.fbtx_tl_ptr_value    asl_ctb.fbtx_tl_ptr_value    1600 1675}
  {asl_fbtx.fbtx_tl_ptr_wen      asl_ctb.fbtx_tl_ptr_wen      1600 1675}
  {asl_fbtx.fbtx_tl_rd_en        asl_ctb.fbtx_tl_rd_en        1600 1675}
  {asl_fbtx.fbtx_tl_rd_row       asl_ctb.fbtx_tl_rd_row       1600 1675}
  {asl_flt.flt_wr_count          asl_csr.flt_wr_count         1600 1675}
  {asl_gap.gap_ev_drop           asl_csr.gap_ev_drop          1600 1675}
  {asl_gap.gap_info              asl_csr.gap_info             1600 1675}
  {asl_lane.lane_index_s3        asl_flt.lane_index_s3        2075 1200}
  {asl_sel.sel_grant_s9          asl_lane.sel_grant_s9        1600 1675}
  {asl_sel.sel_rd_en_s9          asl_csr.sel_rd_en_s9         1600 1675}
  {asl_sel.sel_rd_en_s9          asl_ctb.sel_rd_en_s9         1600 1675}
  {asl_sel.sel_rd_leaf_s9        asl_ctb.sel_rd_leaf_s9       1600 1675}
  {asl_sel.sel_tile_rsv          asl_csr.sel_tile_rsv         1600 1675}
  {asl_sel.sel_tile_use          asl_csr.sel_tile_use         1600 1675}
}

# ---------------------------------------------------------------- unit tops
# In a unit run the ports face flops of sibling units on the same clock
# tree. Port delays are therefore taken from one of the unit's register clock
# pins, so that after clock tree synthesis both ends carry the insertion
# delay. Without this, every input that goes straight to a flop fails hold
# by the whole insertion delay.
#
# A unit takes the delays of its ports from syn/port_budget.tcl. A part
# takes the block's delays, or those of ASL_PORT_DELAY, with a minimum
# output delay of the receiving flop's hold time (about 12 ps), and the
# rst_n of a part or parent also comes from syn/port_budget.tcl.
set part_out_min -15

# A combinational part (asl_fbtx_pick, asl_ctb_decode) has no clk port and
# no register, so clk is a virtual clock and the block's port delays stand.
set unit_registers [all_registers -clock_pins]

if {[info exists ::env(DESIGN_NAME)] && $::env(DESIGN_NAME) ne "asl_top" \
    && [llength $unit_registers] > 0} {
  set reference [lindex $unit_registers 0]
  set_input_delay  -max $in_max       -clock clk -reference_pin $reference $data_inputs
  set_input_delay  -min $in_min       -clock clk -reference_pin $reference $data_inputs
  set_output_delay -max $out_max      -clock clk -reference_pin $reference [all_outputs]
  set_output_delay -min $part_out_min -clock clk -reference_pin $reference [all_outputs]

  set budget_ports 0
  if {[info exists ::env(ASL_PORT_BUDGET)]} {
    source $::env(ASL_PORT_BUDGET)
    foreach entry $port_budget {
      lassign $entry unit port direction class source delay_max delay_min
      if {$unit ne $::env(DESIGN_NAME)} {
        continue
      }
      if {$direction eq "input"} {
        set_input_delay  -max $delay_max -clock clk -reference_pin $reference [get_ports $port]
        set_input_delay  -min $delay_min -clock clk -reference_pin $reference [get_ports $port]
      } else {
        set_output_delay -max $delay_max -clock clk -reference_pin $reference [get_ports $port]
        set_output_delay -min $delay_min -clock clk -reference_pin $reference [get_ports $port]
      }
      incr budget_ports
    }
  }
  puts "constraints.sdc: $budget_ports ports of $::env(DESIGN_NAME) from the unit budgets"
}
