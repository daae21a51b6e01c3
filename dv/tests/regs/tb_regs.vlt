`verilator_config

// The counter tests load these registers just below the 32-bit top, which
// the ports would take up to 2^31 cycles to reach
public_flat_rw -module "nh_regs_elog" -var "err_count_r"
public_flat_rw -module "nh_regs_elog" -var "ecc_single_r"
public_flat_rw -module "nh_regs_elog" -var "ecc_double_r"
public_flat_rw -module "nh_regs_elog" -var "overflow_r"
public_flat_rw -module "nh_regs_cache" -var "hit_r"
public_flat_rw -module "nh_regs_cache" -var "miss_r"
