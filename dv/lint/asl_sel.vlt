`verilator_config
// ============================================================================
// asl_sel.vlt : Verilator lint waivers for the selector tiles
// ============================================================================

// The clock-gate wrapper models the ICG enable latch on purpose, and the wide
// tile stage registers sit behind these gates.
lint_off -rule LATCH -file "*rtl/lib/asl_cg.v" -match "*u_cg_s10.en_latch*"
lint_off -rule LATCH -file "*rtl/lib/asl_cg.v" -match "*u_cg_s11.en_latch*"
