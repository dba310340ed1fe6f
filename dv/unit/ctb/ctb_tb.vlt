`verilator_config
// ============================================================================
// ctb_tb.vlt : testbench access to the from-leaf macro words
// ============================================================================

// The parity test flips stored bits through VPI.
public_flat_rw -module "asl_ram_rf" -var "mem_q"
