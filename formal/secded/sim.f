// Simulation of the SECDED harness. Paths are relative to the repository root.
rtl/common/nh_secded_pkg.sv
rtl/common/nh_popcount.sv
rtl/common/nh_secded_enc.sv
rtl/common/nh_secded_dec.sv
rtl/common/nh_secded_enc_wide.sv
rtl/common/nh_secded_dec_wide.sv
formal/secded/nh_fv_secded.sv
formal/secded/nh_fv_secded_tb.sv
