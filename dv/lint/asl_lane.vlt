`verilator_config
// ============================================================================
// asl_lane.vlt : Verilator lint waivers for the lane pipeline
// ============================================================================

// ---------------------------------------------------------------- hash fields
// H0 bit 31 lies above the tag and H1 bits 15:8 lie between the slot and the
// dividend. Neither field is defined, so the lane leaves them unread.
lint_off -rule UNUSEDSIGNAL -file "*rtl/units/asl_lane.v" -match "*'hash_h0_s3'?31?"
lint_off -rule UNUSEDSIGNAL -file "*rtl/units/asl_lane.v" -match "*'hash_h1_s3'?15:8?"
