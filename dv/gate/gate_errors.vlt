`verilator_config
// ============================================================================
// gate_errors.vlt : testbench access to RAM macro words in netlists
// ============================================================================

public_flat_rw -module "fakeram7_2048x39"   -var "mem"
public_flat_rw -module "fakeram7_256x256"   -var "mem"
public_flat_rw -module "fakeregfile_128x64" -var "mem"
