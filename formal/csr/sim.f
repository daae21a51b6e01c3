// Simulation of the nh_csr window harness, with the real RAM wrapper and macro
// models. Paths are relative to the repository root.
-f rtl/macros.f
rtl/common/nh_pkg.sv
rtl/common/nh_secded_pkg.sv
rtl/common/nh_ram_pkg.sv
rtl/csr/nh_csr_pkg.sv
rtl/common/nh_popcount.sv
rtl/common/nh_find_first.sv
rtl/common/nh_fifo.sv
rtl/common/nh_rr_arb.sv
rtl/common/nh_secded_enc.sv
rtl/common/nh_secded_dec.sv
rtl/common/nh_secded_enc_wide.sv
rtl/common/nh_secded_dec_wide.sv
rtl/common/nh_ram_macro_1r1w.sv
rtl/common/nh_ram_read.sv
rtl/common/nh_ram_1r1w.sv
rtl/csr/nh_csr_decode.sv
rtl/csr/nh_csr_token.sv
rtl/csr/nh_csr_window.sv
formal/csr/nh_fv_csr.sv
formal/csr/nh_fv_csr_tb.sv
