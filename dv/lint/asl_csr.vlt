`verilator_config
// ============================================================================
// asl_csr.vlt : Verilator lint waivers for asl_csr
// ============================================================================

// PPROT is an APB4 port that the block ignores
lint_off -rule UNUSEDSIGNAL -file "*rtl/units/asl_csr.v" -match "*'pprot'*"

// The clock-gate wrapper models the ICG enable latch on purpose. It gates the
// configuration register group.
lint_off -rule LATCH -file "*rtl/lib/asl_cg.v" -match "*u_csr.u_cfg_cg.en_latch*"
