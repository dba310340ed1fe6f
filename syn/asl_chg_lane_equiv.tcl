# ============================================================================
# asl_chg_lane_equiv.tcl : lane against its unbanked form
# ============================================================================
# Run from the repository root by make equiv-chg_lane. ASL_EQUIV_GOLD names
# the lane with its eight replicas inline, ASL_EQUIV_GATE the folder with the
# asl_chg_lane.v and asl_chg_bank.v to check, and ASL_EQUIV_ROOT the tree whose
# rtl/include, RAM wrapper, modulo and k-th select both designs are read with.
# The RAM wrapper and the unchanged modulo and k-th select modules are black
# boxes, so their instances become ports of both designs: their inputs are
# compared as outputs, and their outputs are shared free inputs.

set gold     $::env(ASL_EQUIV_GOLD)
set gate_dir $::env(ASL_EQUIV_GATE)
set root     $::env(ASL_EQUIV_ROOT)
set macros   8
set banks    2

# ---------------------------------------------------------------- read
# The gate's replicas sit one level down, so they take the gold names before
# the instances become ports.
proc asl_read { name files banked } {
  global macros banks root
  yosys read_verilog -lib $root/rtl/lib/asl_ram_sp.v
  yosys read_verilog -lib -I$root/rtl/include $root/rtl/units/asl_chg_mod.v \
    $root/rtl/units/asl_chg_kth.v
  yosys read_verilog -I$root/rtl/include {*}$files
  yosys hierarchy -check -top asl_chg_lane
  yosys proc
  yosys async2sync
  yosys flatten
  yosys opt_clean
  yosys cd asl_chg_lane
  if { $banked } {
    set per_bank [expr { $macros / $banks }]
    for {set m 0} {$m < $macros} {incr m} {
      set bank [expr { $m / $per_bank }]
      set local [expr { $m % $per_bank }]
      yosys rename "g_bank\[$bank\].u_bank.g_macro\[$local\].u_replica" "g_macro\[$m\].u_replica"
    }
  }
  yosys cd ..
  yosys expose -evert asl_chg_lane/c:g_macro* asl_chg_lane/c:u_mod asl_chg_lane/c:u_kth
  yosys opt_clean
  yosys rename asl_chg_lane $name
  yosys design -stash $name
}

asl_read gold [list $gold] 0
asl_read gate [list $gate_dir/asl_chg_bank.v $gate_dir/asl_chg_lane.v] 1

# ---------------------------------------------------------------- compare
yosys design -copy-from gold -as gold gold
yosys design -copy-from gate -as gate gate
yosys select -count gold/i:* gold/o:* gate/i:* gate/o:*
yosys equiv_make gold gate equiv
yosys hierarchy -top equiv
# Registers match by name, so each compare is proved on its own input cone
# and the induction takes whatever that leaves.
yosys equiv_struct
yosys equiv_simple
yosys equiv_induct
yosys equiv_status -assert
