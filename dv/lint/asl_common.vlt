`verilator_config
// ============================================================================
// asl_common.vlt : lint waivers shared by every unit
// ============================================================================

// The clock-gate model holds its enable in a latch while the clock is low,
// which is the cell it stands for.
lint_off -rule LATCH -file "*rtl/lib/asl_cg.v"

// Every module includes the shared localparam files and uses only some of them.
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'ASL_*'"

// The synchronizer's flops are reset asynchronously and their output is the
// block's reset, which is what the warning describes.
lint_off -rule SYNCASYNCNET -file "*rtl/lib/asl_rst_sync.v"
