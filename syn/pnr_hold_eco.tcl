# ============================================================================
# pnr_hold_eco.tcl : post-route hold repair of a finished layout run
# ============================================================================
# Run by the flow's "run" target after the finish step. The routed database is
# kept once as 6_final_pre_eco.*, and every run starts again from that copy.
# A run that leaves a routing violation or an unrouted net stops with an
# error and leaves 6_final.* as they were.

source $::env(SCRIPTS_DIR)/load.tcl

set results      $::env(RESULTS_DIR)
set hold_margin  [expr { [info exists ::env(ECO_HOLD_MARGIN)]  ? $::env(ECO_HOLD_MARGIN)  : 3 }]
set setup_margin [expr { [info exists ::env(ECO_SETUP_MARGIN)] ? $::env(ECO_SETUP_MARGIN) : 10 }]
set final_files  {6_final.odb 6_final.spef 6_final.def 6_final.v}

# ---------------------------------------------------------------- routed copy
foreach name $final_files {
  set kept $results/[file rootname $name]_pre_eco[file extension $name]
  if { ![file exists $kept] } {
    file copy $results/$name $kept
  }
}

load_design 6_final_pre_eco.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $results/6_final_pre_eco.spef
set block [ord::get_db_block]

proc report_corners { stage } {
  foreach corner $::env(CORNERS) {
    set scene [sta::find_scene $corner]
    puts [format "%s %s setup_ws_ps %.3f hold_ws_ps %.3f hold_tns_ps %.3f" $stage $corner \
      [expr { [sta::worst_slack_scene $scene max] * 1e12 }] \
      [expr { [sta::worst_slack_scene $scene min] * 1e12 }] \
      [expr { [sta::total_negative_slack_scene_cmd $scene min] * 1e12 }]]
  }
}

# ---------------------------------------------------------------- hold before
report_corners before
report_checks -path_delay min -scenes BC -group_path_count 5 -format full_clock_expanded

# ---------------------------------------------------------------- snapshot
proc net_terms { net } {
  set terms {}
  foreach iterm [$net getITerms] {
    lappend terms [[$iterm getInst] getName]/[[$iterm getMTerm] getName]
  }
  foreach bterm [$net getBTerms] {
    lappend terms [$bterm getName]
  }
  return [lsort $terms]
}

proc inst_place { inst } {
  return [list [[$inst getMaster] getName] [$inst getLocation] [$inst getOrient]]
}

set places [dict create]
foreach inst [$block getInsts] {
  if { ![[$inst getMaster] isFiller] } {
    dict set places [$inst getName] [inst_place $inst]
  }
}
set terms [dict create]
foreach net [$block getNets] {
  dict set terms [$net getName] [net_terms $net]
}

# ---------------------------------------------------------------- repair
# Nets left unchanged keep their extracted parasitics during repair, and the
# resizer estimates the nets it changes from global routes.
if { ![grt::have_routes] } {
  error "no global route guides in 6_final_pre_eco.odb"
}
remove_fillers
set_dont_use $::env(DONT_USE_CELLS)
set_placement_padding -global \
  -left $::env(CELL_PAD_IN_SITES_DETAIL_PLACEMENT) \
  -right $::env(CELL_PAD_IN_SITES_DETAIL_PLACEMENT)
set cells_before [llength [$block getInsts]]
repair_timing -hold -hold_margin $hold_margin -setup_margin $setup_margin -verbose
puts "hold buffers added [expr { [llength [$block getInsts]] - $cells_before }]"

# ---------------------------------------------------------------- legalize
global_route -start_incremental
detailed_placement
global_route -end_incremental
check_placement -verbose

# ---------------------------------------------------------------- touched nets
# A net is rerouted in full when its pins changed or one of its cells moved,
# because its old wire no longer ends on its pins. Incremental global routing
# already drops the wires of the nets it reroutes, and the rest go here.
set touched [dict create]
foreach inst [$block getInsts] {
  set name [$inst getName]
  if { [dict exists $places $name] && [dict get $places $name] eq [inst_place $inst] } {
    continue
  }
  foreach iterm [$inst getITerms] {
    set net [$iterm getNet]
    if { $net ne "NULL" } {
      dict set touched [$net getName] $net
    }
  }
}
foreach net [$block getNets] {
  set name [$net getName]
  if { ![dict exists $terms $name] || [dict get $terms $name] ne [net_terms $net] } {
    dict set touched $name $net
  }
}

set rerouted 0
dict for {name net} $touched {
  if { [$net isSpecial] || [$net getWire] eq "NULL" } {
    continue
  }
  odb::dbWire_destroy [$net getWire]
  incr rerouted
}
puts "touched nets [dict size $touched], wires removed here $rerouted"

# ---------------------------------------------------------------- route
set route_args {}
append_env_var route_args dbProcessNode -db_process_node 1
append_env_var route_args OR_SEED -or_seed 1
append_env_var route_args OR_K -or_k 1
append_env_var route_args VIA_IN_PIN_MIN_LAYER -via_in_pin_bottom_layer 1
append_env_var route_args VIA_IN_PIN_MAX_LAYER -via_in_pin_top_layer 1
append_env_var route_args DISABLE_VIA_GEN -disable_via_gen 0
append_env_var route_args DETAILED_ROUTE_END_ITERATION -droute_end_iter 1
detailed_route -output_drc $::env(REPORTS_DIR)/6_hold_eco_drc.rpt -verbose 1 {*}$route_args

set violations [drt::detailed_route_num_drvs]
check_antennas -report_file $::env(REPORTS_DIR)/6_hold_eco_antennas.log
puts "routing violations after repair $violations"

# ---------------------------------------------------------------- fill
filler_placement $::env(FILL_CELLS)
check_placement

# ---------------------------------------------------------------- result
if { $violations != 0 || ![design_is_routed -verbose] } {
  write_db $results/6_final_eco_failed.odb
  error "hold repair left $violations routing violations or unrouted nets, see 6_final_eco_failed.odb"
}

define_process_corner -ext_model_index 0 X
extract_parasitics -ext_model_file $::env(RCX_RULES)
write_spef $results/6_final.spef
file delete $::env(DESIGN_NAME).totCap
read_spef $results/6_final.spef
report_corners after
report_checks -path_delay min -scenes BC -group_path_count 5 -format full_clock_expanded

write_db $results/6_final.odb
write_verilog $results/6_final.v -remove_cells [find_physical_only_masters]
source $::env(SCRIPTS_DIR)/deleteRoutingObstructions.tcl
deleteRoutingObstructions
write_def $results/6_final.def
