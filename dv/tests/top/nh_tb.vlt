`verilator_config

// The tests reach the ports and bench signals of nh_tb_top and nothing below
// it, so only these are public and the design is optimized as a whole.
public_flat_rw -module "nh_tb_top" -var "*"
