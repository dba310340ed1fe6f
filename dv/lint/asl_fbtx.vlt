`verilator_config
// ============================================================================
// asl_fbtx.vlt : lint waivers for the pick port
// ============================================================================

// Picks carry no table pair until the to-leaf table exists, so the leaf of a
// request is not read yet.
lint_off -rule UNUSEDSIGNAL -file "*rtl/units/asl_fbtx.v" -match "*'pick_leaf'*"
