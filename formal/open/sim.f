// Simulation of the nh_csr_open harness. Paths are relative to the repository root.
rtl/common/nh_pkg.sv
rtl/common/nh_secded_pkg.sv
rtl/csr/nh_csr_pkg.sv
rtl/csr/nh_csr_open.sv
formal/open/nh_fv_open.sv
formal/open/nh_fv_open_tb.sv
