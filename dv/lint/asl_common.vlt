`verilator_config
// ============================================================================
// waivers.vlt : Verilator lint waivers, each with its reason
// ============================================================================

// The clock-gate model holds its enable in a latch while the clock is low,
// which is the cell it stands for.
lint_off -rule LATCH -file "*rtl/lib/asl_cg.v"

// Every module includes the shared localparam files and uses only some of them.
lint_off -rule UNUSEDPARAM -file "*rtl/include/asl_defs.vh"
lint_off -rule UNUSEDPARAM -file "*rtl/include/asl_regs.vh"
