// Shared RTL library, in compile order. Paths are relative to the repository
// root: pass this list with -f from the root.
rtl/common/nh_pkg.sv
rtl/common/nh_secded_pkg.sv
rtl/common/nh_ram_pkg.sv
rtl/common/nh_popcount.sv
rtl/common/nh_find_first.sv
rtl/common/nh_find_first2.sv
rtl/common/nh_secded_enc.sv
rtl/common/nh_secded_dec.sv
rtl/common/nh_secded_enc_wide.sv
rtl/common/nh_secded_dec_wide.sv
rtl/common/nh_ecc_inject.sv
rtl/common/nh_ram_macro_1rw.sv
rtl/common/nh_ram_macro_1r1w.sv
rtl/common/nh_ram_read.sv
rtl/common/nh_ram_1rw.sv
rtl/common/nh_ram_1r1w.sv
rtl/common/nh_fifo.sv
rtl/common/nh_skid.sv
rtl/common/nh_rr_arb.sv
rtl/common/nh_wrr_arb.sv
