# ============================================================================
# timing_quick.tcl : coarse placement and repair_design after floorplan
# ============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 2_1_floorplan.odb 2_1_floorplan.sdc
set_dont_use $::env(DONT_USE_CELLS)

# ---------------------------------------------------------------- placement
# Macros are left to the global placer and the run stops at a high overflow,
# so cell positions are only good enough to size wires for repair_design.
place_pins -hor_layers $::env(IO_PLACER_H) -ver_layers $::env(IO_PLACER_V)
global_placement -skip_initial_place -density $::env(PLACE_DENSITY) -overflow 0.3
estimate_parasitics -placement

# ---------------------------------------------------------------- buffering
repair_design -verbose

source [file join [file dirname [file normalize [info script]]] timing_report.tcl]
