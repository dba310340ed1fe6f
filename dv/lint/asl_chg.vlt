`verilator_config
// ============================================================================
// asl_chg.vlt : Verilator lint waivers for the group tables
// ============================================================================

// ---------------------------------------------------------------- remap modulo
// Only the low bits of the quotient estimate enter the remainder, because the
// partial remainder is below twice the count. The product bits below 2^16 are
// the fraction of the estimate.
lint_off -rule UNUSEDSIGNAL -file "*rtl/units/asl_chg_mod.v" -match "*'chg_prod_s11'*"

// The corrected remainder is below the count, so its top bit is always zero.
lint_off -rule UNUSEDSIGNAL -file "*rtl/units/asl_chg_mod.v" -match "*'chg_rem_s12'*"
