`verilator_config
// ============================================================================
// asl_ctb.vlt : Verilator lint waivers for the congestion tables
// ============================================================================

// The to-leaf table is not built yet. Its update inputs stay on the port list
// so that the wiring at the top does not change when it is added.
lint_off -rule UNUSEDSIGNAL -file "*rtl/units/asl_ctb.v" -match "*fbrx_tl_*"
