// Simulation of the nh_csr_decode harness. Paths are relative to the repository root.
rtl/common/nh_pkg.sv
rtl/common/nh_secded_pkg.sv
rtl/csr/nh_csr_pkg.sv
rtl/csr/nh_csr_decode.sv
formal/decode/nh_fv_decode.sv
formal/decode/nh_fv_decode_tb.sv
