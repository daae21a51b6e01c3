// Simulation of the nh_regs_elog harness. Paths are relative to the repository root.
-f rtl/macros.f
rtl/common/nh_pkg.sv
rtl/common/nh_secded_pkg.sv
rtl/common/nh_ram_pkg.sv
rtl/common/nh_find_first.sv
rtl/common/nh_secded_enc.sv
rtl/common/nh_secded_dec.sv
rtl/common/nh_ecc_inject.sv
rtl/common/nh_ram_macro_1r1w.sv
rtl/common/nh_ram_read.sv
rtl/common/nh_ram_1r1w.sv
rtl/common/nh_rr_arb.sv
rtl/regs/nh_regs_elog.sv
formal/elog/nh_fv_elog.sv
formal/elog/nh_fv_elog_tb.sv
