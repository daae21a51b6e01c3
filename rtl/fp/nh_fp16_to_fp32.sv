// FP16 to FP32, exact, combinational
module nh_fp16_to_fp32
  import nh_fp_pkg::*;
(
    input  logic [FP16_W-1:0] i_value,
    output logic [FP32_W-1:0] o_value
);

  localparam int COUNT_W = $clog2(FP16_FRAC_W + 1);
  localparam int EXP_OFFSET = FP32_BIAS - FP16_BIAS;
  localparam int FRAC_PAD = FP32_FRAC_W - FP16_FRAC_W;

  fp16_t                   value;
  logic  [    COUNT_W-1:0] leading_zeros;
  logic                    fraction_zero;
  logic  [FP16_FRAC_W-1:0] subnormal_fraction;
  logic  [ FP32_EXP_W-1:0] subnormal_exponent;

  assign value = i_value;

  nh_fp_lzc #(
      .WIDTH(FP16_FRAC_W)
  ) u_lzc (
      .i_value(value.fraction),
      .o_count(leading_zeros),
      .o_zero (fraction_zero)
  );

  // A subnormal 0.f x 2^-14 becomes 1.f' x 2^(-15 - leading zeros)
  always_comb begin
    subnormal_fraction = (value.fraction << leading_zeros) << 1;
    subnormal_exponent = FP32_EXP_W'(EXP_OFFSET) - FP32_EXP_W'(leading_zeros);

    if (value.exponent == FP16_EXP_MAX) begin
      o_value = fraction_zero ? {value.sign, FP32_EXP_MAX, {FP32_FRAC_W{1'b0}}} : FP32_QNAN;
    end else if (value.exponent != '0) begin
      o_value = {
        value.sign,
        FP32_EXP_W'(value.exponent) + FP32_EXP_W'(EXP_OFFSET),
        value.fraction,
        {FRAC_PAD{1'b0}}
      };
    end else if (fraction_zero) begin
      o_value = {value.sign, {(FP32_W - 1) {1'b0}}};
    end else begin
      o_value = {value.sign, subnormal_exponent, subnormal_fraction, {FRAC_PAD{1'b0}}};
    end
  end

`ifndef SYNTHESIS
  a_nan_canonical :
  assert final ($isunknown(i_value) || !fp32_is_nan(o_value) || o_value == FP32_QNAN);
`endif

endmodule
