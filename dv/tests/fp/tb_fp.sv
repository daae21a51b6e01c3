// Testbench top: LANES copies of every FP32 datapath module side by side
module tb_fp
  import nh_fp_pkg::*;
#(
    parameter int LANES = 8
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_hold,

    // nh_fp32_fma
    input  logic                    i_fma_valid,
    input  logic                    i_fma_max,
    input  logic [LANES*FP32_W-1:0] i_fma_a,
    input  logic [LANES*FP32_W-1:0] i_fma_b,
    input  logic [LANES*FP32_W-1:0] i_fma_c,
    output logic                    o_fma_valid,
    output logic [LANES*FP32_W-1:0] o_fma_result,

    // nh_fp32_dequant
    input  logic                    i_deq_valid,
    input  logic [LANES*FP32_W-1:0] i_deq_scale,
    input  logic [     LANES*8-1:0] i_deq_q,
    input  logic [LANES*FP32_W-1:0] i_deq_bias,
    output logic                    o_deq_valid,
    output logic [LANES*FP32_W-1:0] o_deq_result,

    // nh_mean_scale
    input  logic                    i_mean_valid,
    input  logic [LANES*FP32_W-1:0] i_mean_sum,
    input  logic [    LANES*34-1:0] i_mean_recip,
    input  logic [     LANES*4-1:0] i_mean_shift,
    output logic                    o_mean_valid,
    output logic [LANES*FP32_W-1:0] o_mean_result,

    // nh_recip
    input  logic                i_recip_valid,
    input  logic [LANES*16-1:0] i_recip_count,
    output logic                o_recip_valid,
    output logic [LANES*34-1:0] o_recip_value,
    output logic [ LANES*4-1:0] o_recip_shift,

    // Combinational converters and max
    input  logic [LANES*FP32_W-1:0] i_max_a,
    input  logic [LANES*FP32_W-1:0] i_max_b,
    output logic [LANES*FP32_W-1:0] o_max,
    input  logic [LANES*FP16_W-1:0] i_half,
    output logic [LANES*FP32_W-1:0] o_half_wide,
    input  logic [LANES*BF16_W-1:0] i_brain,
    output logic [LANES*FP32_W-1:0] o_brain_wide,
    input  logic [     LANES*8-1:0] i_fp8,
    input  logic [       LANES-1:0] i_fp8_e5m2,
    output logic [LANES*FP32_W-1:0] o_fp8_wide,
    input  logic [LANES*FP32_W-1:0] i_narrow,
    output logic [LANES*FP16_W-1:0] o_narrow_half,
    output logic [LANES*BF16_W-1:0] o_narrow_brain
);

  logic [LANES-1:0] fma_valid;
  logic [LANES-1:0] deq_valid;
  logic [LANES-1:0] mean_valid;
  logic [LANES-1:0] recip_valid;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    nh_fp32_fma u_fma (
        .i_clk   (i_clk),
        .i_rst_n (i_rst_n),
        .i_hold  (i_hold),
        .i_valid (i_fma_valid),
        .i_max   (i_fma_max),
        .i_a     (i_fma_a[lane*FP32_W+:FP32_W]),
        .i_b     (i_fma_b[lane*FP32_W+:FP32_W]),
        .i_c     (i_fma_c[lane*FP32_W+:FP32_W]),
        .o_valid (fma_valid[lane]),
        .o_result(o_fma_result[lane*FP32_W+:FP32_W])
    );

    nh_fp32_dequant u_deq (
        .i_clk   (i_clk),
        .i_rst_n (i_rst_n),
        .i_hold  (i_hold),
        .i_valid (i_deq_valid),
        .i_scale (i_deq_scale[lane*FP32_W+:FP32_W]),
        .i_q     (i_deq_q[lane*8+:8]),
        .i_bias  (i_deq_bias[lane*FP32_W+:FP32_W]),
        .o_valid (deq_valid[lane]),
        .o_result(o_deq_result[lane*FP32_W+:FP32_W])
    );

    nh_mean_scale u_mean (
        .i_clk   (i_clk),
        .i_rst_n (i_rst_n),
        .i_hold  (i_hold),
        .i_valid (i_mean_valid),
        .i_sum   (i_mean_sum[lane*FP32_W+:FP32_W]),
        .i_recip (i_mean_recip[lane*34+:34]),
        .i_shift (i_mean_shift[lane*4+:4]),
        .o_valid (mean_valid[lane]),
        .o_result(o_mean_result[lane*FP32_W+:FP32_W])
    );

    nh_recip u_recip (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_hold (i_hold),
        .i_valid(i_recip_valid),
        .i_count(i_recip_count[lane*16+:16]),
        .o_valid(recip_valid[lane]),
        .o_recip(o_recip_value[lane*34+:34]),
        .o_shift(o_recip_shift[lane*4+:4])
    );

    nh_fp32_max u_max (
        .i_a  (i_max_a[lane*FP32_W+:FP32_W]),
        .i_b  (i_max_b[lane*FP32_W+:FP32_W]),
        .o_max(o_max[lane*FP32_W+:FP32_W])
    );

    nh_fp16_to_fp32 u_half_wide (
        .i_value(i_half[lane*FP16_W+:FP16_W]),
        .o_value(o_half_wide[lane*FP32_W+:FP32_W])
    );

    nh_bf16_to_fp32 u_brain_wide (
        .i_value(i_brain[lane*BF16_W+:BF16_W]),
        .o_value(o_brain_wide[lane*FP32_W+:FP32_W])
    );

    nh_fp8_to_fp32 u_fp8_wide (
        .i_value(i_fp8[lane*8+:8]),
        .i_e5m2 (i_fp8_e5m2[lane]),
        .o_value(o_fp8_wide[lane*FP32_W+:FP32_W])
    );

    nh_fp32_to_fp16 u_narrow_half (
        .i_value(i_narrow[lane*FP32_W+:FP32_W]),
        .o_value(o_narrow_half[lane*FP16_W+:FP16_W])
    );

    nh_fp32_to_bf16 u_narrow_brain (
        .i_value(i_narrow[lane*FP32_W+:FP32_W]),
        .o_value(o_narrow_brain[lane*BF16_W+:BF16_W])
    );
  end

  assign o_fma_valid   = fma_valid[0];
  assign o_deq_valid   = deq_valid[0];
  assign o_mean_valid  = mean_valid[0];
  assign o_recip_valid = recip_valid[0];

endmodule
