// The update unit with the library and FP parts it uses, for its own bench
-f rtl/macros.f
rtl/common/nh_pkg.sv
rtl/common/nh_secded_pkg.sv
rtl/common/nh_ram_pkg.sv
rtl/common/nh_popcount.sv
rtl/common/nh_secded_enc.sv
rtl/common/nh_secded_dec.sv
rtl/common/nh_secded_enc_wide.sv
rtl/common/nh_secded_dec_wide.sv
rtl/common/nh_ecc_inject.sv
rtl/common/nh_ram_macro_1r1w.sv
rtl/common/nh_ram_read.sv
rtl/common/nh_ram_1r1w.sv
rtl/common/nh_fifo.sv
rtl/common/nh_skid.sv
rtl/fp/nh_fp_pkg.sv
rtl/fp/nh_fp_lzc.sv
rtl/fp/nh_fp32_round.sv
rtl/fp/nh_carry_select_add.sv
rtl/fp/nh_fp32_add_stage.sv
rtl/fp/nh_fp32_max.sv
rtl/fp/nh_fp32_fma.sv
rtl/fp/nh_recip_table.sv
rtl/fp/nh_recip.sv
rtl/fp/nh_mean_scale.sv
rtl/upd/nh_upd_sqrt.sv
rtl/upd/nh_upd_div.sv
rtl/upd/nh_upd_sum.sv
rtl/upd/nh_upd_scalar.sv
rtl/upd/nh_upd_buf.sv
rtl/upd/nh_upd_lanes.sv
rtl/upd/nh_upd.sv
