`verilator_config
// ============================================================================
// waivers.vlt : Verilator lint waivers, each with its reason
// ============================================================================
