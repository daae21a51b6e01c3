// Dequantization fma(scale, q, bias) for an unsigned 8-bit q, four stages
//
// This is the FMA datapath cut down to a 24 x 8 product, which fits into one
// stage beside the alignment of the bias, so the whole operation takes four
// cycles. The window is the FMA's with a 32-bit product. Bias bits shifted
// below bit 0 are jammed into it, and the product starts at bit 3.
module nh_fp32_dequant
  import nh_fp_pkg::*;
#(
    parameter int LATENCY = 4,
    parameter int Q_W = 8
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_hold,

    input logic              i_valid,
    input logic [FP32_W-1:0] i_scale,
    input logic [   Q_W-1:0] i_q,
    input logic [FP32_W-1:0] i_bias,

    output logic              o_valid,
    output logic [FP32_W-1:0] o_result
);

  // Window layout: product at [PROD_LSB+31:PROD_LSB], bias at most at [60:37]
  localparam int PROD_W = FP32_SIG_W + Q_W;
  localparam int PROD_LSB = 3;
  localparam int ADDEND_TOP_LSB = PROD_LSB + PROD_W + 2;
  localparam int WINDOW_W = ADDEND_TOP_LSB + FP32_SIG_W + 1;
  localparam int SHIFT_W = $clog2(WINDOW_W);
  localparam int SHIFT_MAX = WINDOW_W - 1;
  localparam int EXP_DIFF_W = FP32_EXP_W + 2;
  // Shift of the bias below its top position is es - eb + SHIFT_OFFSET (biased)
  localparam int SHIFT_OFFSET = ADDEND_TOP_LSB - PROD_LSB;
  // Exponent of the window's top bit, biased less one, is es + PROD_EXP_OFFSET
  localparam int PROD_EXP_OFFSET = WINDOW_W - 1 - PROD_LSB - FP32_FRAC_W - 1;

  // Stage 1: special cases, product, alignment of the bias
  fp32_t scale;
  fp32_t bias;
  fp_class_t scale_class;
  fp_class_t bias_class;
  logic q_zero;
  logic invalid;
  logic signed [EXP_DIFF_W-1:0] shift_raw;
  logic [SHIFT_W-1:0] shift;
  logic addend_on_top;
  logic [WINDOW_W-1:0] addend_top;
  logic [WINDOW_W-1:0] addend_lost;
  logic [PROD_W-1:0] product;
  logic [WINDOW_W-1:0] addend;
  logic [RND_EXP_W-1:0] exponent;
  logic special;
  logic [FP32_W-1:0] special_value;

  always_comb begin
    scale = i_scale;
    bias = i_bias;
    scale_class = fp32_class(scale);
    bias_class = fp32_class(bias);
    q_zero = (i_q == '0);
    invalid = scale_class.is_nan | bias_class.is_nan | (scale_class.is_inf & q_zero)
            | (scale_class.is_inf & bias_class.is_inf & (scale.sign != bias.sign));

    special = 1'b1;
    if (invalid) begin
      special_value = FP32_QNAN;
    end else if (scale_class.is_inf) begin
      special_value = scale;
    end else if (bias_class.is_inf) begin
      special_value = bias;
    end else if ((scale_class.is_zero || q_zero) && bias_class.is_zero) begin
      special_value = {scale.sign & bias.sign, {(FP32_W - 1) {1'b0}}};
    end else if (scale_class.is_zero || q_zero) begin
      special_value = bias;
    end else begin
      special = 1'b0;
      special_value = bias;
    end

    shift_raw = $signed(EXP_DIFF_W'(fp32_exponent(scale))) -
        $signed(EXP_DIFF_W'(fp32_exponent(bias))) + $signed(EXP_DIFF_W'(SHIFT_OFFSET));
    addend_on_top = shift_raw < 0;
    if (addend_on_top) begin
      shift = '0;
      exponent = RND_EXP_W'(fp32_exponent(bias));
    end else begin
      shift = (shift_raw > $signed(EXP_DIFF_W'(SHIFT_MAX))) ? SHIFT_W'(SHIFT_MAX) :
          SHIFT_W'(shift_raw);
      exponent = RND_EXP_W'(fp32_exponent(scale)) + RND_EXP_W'(PROD_EXP_OFFSET);
    end

    addend_top = WINDOW_W'(fp32_significand(bias)) << ADDEND_TOP_LSB;
    addend_lost = addend_top & ~(WINDOW_W'('1) << shift);
    addend = (addend_top >> shift) | WINDOW_W'(addend_lost != '0);
    product = PROD_W'(fp32_significand(scale)) * PROD_W'(i_q);
  end

  // Stage 2 adds, stages 3 and 4 normalize and round
  nh_fp32_add_stage #(
      .PROD_W  (PROD_W),
      .PROD_LSB(PROD_LSB),
      .WINDOW_W(WINDOW_W)
  ) u_add (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_hold         (i_hold),
      .i_valid        (i_valid),
      .i_prod_sign    (scale.sign),
      .i_addend_sign  (bias.sign),
      .i_product      (product),
      .i_addend       (addend),
      .i_exponent     (exponent),
      .i_special      (special),
      .i_special_value(special_value),
      .o_valid        (o_valid),
      .o_result       (o_result)
  );

`ifndef SYNTHESIS
  initial begin
    if (LATENCY != 4) $error("nh_fp32_dequant has a fixed latency of 4");
  end

  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_valid));
`endif

endmodule
