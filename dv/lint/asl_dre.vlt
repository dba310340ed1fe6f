`verilator_config
// ============================================================================
// asl_dre.vlt : Verilator lint waivers for the estimators
// ============================================================================

// The clock-gate wrapper models the ICG enable latch on purpose, and every
// estimator count sits behind one of these gates.
lint_off -rule LATCH -file "*rtl/lib/asl_cg.v" -match "*u_dre.g_port*en_latch*"
