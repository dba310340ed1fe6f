`verilator_config
// ============================================================================
// fbtx_tb.vlt : testbench access to the to-leaf macro words
// ============================================================================

// The test flips stored bits and compares the table through VPI.
public_flat_rw -module "asl_ram_rf" -var "mem_q"
