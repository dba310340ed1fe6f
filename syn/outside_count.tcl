# ============================================================================
# outside_count.tcl : cell count of a unit outside its parts
# ============================================================================
# The parts and the RAM macros stay black boxes, and the rest is mapped to
# the ASAP7 WC cells as the flow's synthesis maps it (dfflibmap, then abc with
# the speed script and the platform's dont-use list) at the 320 MHz period.

yosys -import

# ---------------------------------------------------------------- settings
set unit     $::env(ASL_UNIT)
set parts    $::env(ASL_OUTSIDE_PARTS)
set work     $::env(ASL_OUTSIDE_DIR)
set flow     $::env(FLOW_HOME)
set lib_dir  $flow/platforms/asap7/lib/NLDM
set period   3125
set macros   {fakeram7_2048x39 fakeram7_256x256 fakeregfile_128x64}

set libs [list \
  $lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz]
set dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

set stat_args {}
foreach lib $libs {
  lappend stat_args -liberty $lib
}
set lib_args $stat_args
foreach cell $dont_use {
  lappend lib_args -dont_use $cell
}

# ---------------------------------------------------------------- read
set slang_args [list -D SYNTHESIS -D ASL_MACROS --compat=vcs --ignore-assertions \
  -I rtl/include --top $unit -f rtl/units/$unit.f {*}[lsort [glob rtl/lib/*.v]] \
  syn/asl_macros_bb.v]
foreach module $parts {
  lappend slang_args --blackboxed-module $module
}
read_slang {*}$slang_args
setattr -unset init
hierarchy -check -top $unit

# ---------------------------------------------------------------- map
synth -flatten -top $unit
opt -purge
dfflibmap {*}$lib_args
opt
setundef -zero

set constr [open $work/abc.constr w]
puts $constr "set_driving_cell BUFx2_ASAP7_75t_R"
puts $constr "set_load 3.898"
close $constr
abc -script $flow/scripts/abc_speed.script {*}$lib_args -constr $work/abc.constr -D $period
opt_clean -purge

tee -o $work/$unit.stat stat {*}$stat_args

# ---------------------------------------------------------------- count
proc count {pattern} {
  return [llength [tee -q -s result.string select -list $pattern]]
}

set part_cells 0
foreach module $parts {
  incr part_cells [count "$unit/t:$module"]
}
set macro_cells 0
foreach module $macros {
  incr macro_cells [count "$unit/t:$module"]
}
set all_cells   [count "$unit/c:*"]
set std_cells   [expr {$all_cells - $part_cells - $macro_cells}]
set flops       [count "$unit/t:DFF*"]
set ports       [count "$unit/x:*"]
splitnets -ports $unit
set port_bits   [count "$unit/x:*"]
set line [format "%-8s cells %6d  flops %6d  ports %4d (%5d bits)  parts %3d  macros %3d" \
  $unit $std_cells $flops $ports $port_bits $part_cells $macro_cells]
log $line
set out [open $work/$unit.txt w]
puts $out $line
close $out
