`verilator_config
// ============================================================================
// skew_tb.vlt : testbench access to the window words
// ============================================================================

// The parity and invalid-entry cases write stored words through VPI.
public_flat_rw -module "asl_ram_rf" -var "mem_q"
