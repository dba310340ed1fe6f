`verilator_config
// ============================================================================
// asl_fbtx.vlt : lint waivers for the pick port and the to-leaf table
// ============================================================================

// These flat copies of the per-macro pick writes and queue heads are read
// only by the bound checker.
lint_off -rule UNUSEDSIGNAL -file "*rtl/units/asl_ctb_tol.v" -match "*'tol_pick_*'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/units/asl_ctb_tol.v" -match "*'tol_head_key'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/units/asl_ctb_tol.v" -match "*'tol_queue_wait'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/units/asl_ctb_tol.v" -match "*'tol_queue_key'*"

// The pointer macro write port of each bank, flattened for the bound checker.
lint_off -rule UNUSEDSIGNAL -file "*rtl/units/asl_ctb_tol.v" -match "*'tol_pw_*'*"
