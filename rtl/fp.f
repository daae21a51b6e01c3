rtl/fp/nh_fp_pkg.sv
rtl/fp/nh_fp_lzc.sv
rtl/fp/nh_fp32_round.sv
rtl/fp/nh_carry_select_add.sv
rtl/fp/nh_fp32_add_stage.sv
rtl/fp/nh_fp32_fma.sv
rtl/fp/nh_fp32_dequant.sv
rtl/fp/nh_fp32_max.sv
rtl/fp/nh_fp16_to_fp32.sv
rtl/fp/nh_bf16_to_fp32.sv
rtl/fp/nh_fp8_to_fp32.sv
rtl/fp/nh_fp32_to_fp16.sv
rtl/fp/nh_fp32_to_bf16.sv
rtl/fp/nh_recip_table.sv
rtl/fp/nh_recip.sv
rtl/fp/nh_mean_scale.sv
