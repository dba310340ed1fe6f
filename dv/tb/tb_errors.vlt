`verilator_config
// ============================================================================
// tb_errors.vlt : testbench access to table words and the irq pin
// ============================================================================

public_flat_rw -module "asl_ram_sp" -var "mem_q"
public_flat_rw -module "asl_ram_rf" -var "mem_q"
public_flat_rw -module "asl_top" -var "irq"
