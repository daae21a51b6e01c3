// Simulation of the nh_csr_check harness. Paths are relative to the repository root.
rtl/common/nh_pkg.sv
rtl/common/nh_secded_pkg.sv
rtl/csr/nh_csr_pkg.sv
rtl/common/nh_find_first.sv
rtl/csr/nh_csr_check.sv
formal/check/nh_fv_check.sv
formal/check/nh_fv_check_tb.sv
