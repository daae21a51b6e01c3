// Simulation of the nh_rob harness, with the real RAM wrapper and macro models.
// Paths are relative to the repository root.
-f rtl/macros.f
rtl/common/nh_pkg.sv
rtl/common/nh_secded_pkg.sv
rtl/common/nh_ram_pkg.sv
rtl/common/nh_popcount.sv
rtl/common/nh_find_first.sv
rtl/common/nh_secded_enc.sv
rtl/common/nh_secded_dec.sv
rtl/common/nh_secded_enc_wide.sv
rtl/common/nh_secded_dec_wide.sv
rtl/common/nh_ecc_inject.sv
rtl/common/nh_ram_macro_1r1w.sv
rtl/common/nh_ram_read.sv
rtl/common/nh_ram_1r1w.sv
rtl/common/nh_rr_arb.sv
rtl/rob/nh_rob.sv
formal/rob/nh_fv_rob.sv
formal/rob/nh_fv_rob_tb.sv
