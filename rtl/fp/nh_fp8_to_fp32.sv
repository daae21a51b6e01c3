// FP8 E4M3 or E5M2 to FP32, exact, combinational
module nh_fp8_to_fp32
  import nh_fp_pkg::*;
(
    input  logic [ FP8_W-1:0] i_value,
    input  logic              i_e5m2,
    output logic [FP32_W-1:0] o_value
);

  // Both formats fit a 5-bit exponent over a 3-bit fraction
  localparam int EXP_W = E5M2_EXP_W;
  localparam int FRAC_W = E4M3_FRAC_W;
  localparam int COUNT_W = $clog2(FRAC_W + 1);
  localparam int E4M3_OFFSET = FP32_BIAS - E4M3_BIAS;
  localparam int E5M2_OFFSET = FP32_BIAS - E5M2_BIAS;
  localparam int FRAC_PAD = FP32_FRAC_W - FRAC_W;

  logic                  sign;
  logic [     EXP_W-1:0] exponent;
  logic [    FRAC_W-1:0] fraction;
  logic [FP32_EXP_W-1:0] offset;
  logic                  exponent_max;
  logic                  is_nan;
  logic                  is_inf;
  logic [   COUNT_W-1:0] leading_zeros;
  logic                  fraction_zero;
  logic [    FRAC_W-1:0] subnormal_fraction;
  logic [FP32_EXP_W-1:0] subnormal_exponent;

  // Fields
  always_comb begin
    sign = i_value[FP8_W-1];
    if (i_e5m2) begin
      exponent = i_value[E5M2_FRAC_W+:E5M2_EXP_W];
      fraction = {i_value[E5M2_FRAC_W-1:0], 1'b0};
      offset = FP32_EXP_W'(E5M2_OFFSET);
      exponent_max = i_value[E5M2_FRAC_W+:E5M2_EXP_W] == '1;
    end else begin
      exponent = EXP_W'(i_value[E4M3_FRAC_W+:E4M3_EXP_W]);
      fraction = i_value[E4M3_FRAC_W-1:0];
      offset = FP32_EXP_W'(E4M3_OFFSET);
      exponent_max = i_value[E4M3_FRAC_W+:E4M3_EXP_W] == '1;
    end
  end

  nh_fp_lzc #(
      .WIDTH(FRAC_W)
  ) u_lzc (
      .i_value(fraction),
      .o_count(leading_zeros),
      .o_zero (fraction_zero)
  );

  // E4M3 has no infinity and one NaN fraction, S.1111.111
  always_comb begin
    is_nan = exponent_max && (i_e5m2 ? !fraction_zero : fraction == '1);
    is_inf = exponent_max && i_e5m2 && fraction_zero;
  end

  // A subnormal 0.f x 2^(1 - bias) becomes 1.f' x 2^(-bias - leading zeros)
  always_comb begin
    subnormal_fraction = (fraction << leading_zeros) << 1;
    subnormal_exponent = offset - FP32_EXP_W'(leading_zeros);

    if (is_nan) begin
      o_value = FP32_QNAN;
    end else if (is_inf) begin
      o_value = {sign, FP32_EXP_MAX, {FP32_FRAC_W{1'b0}}};
    end else if (exponent != '0) begin
      o_value = {sign, FP32_EXP_W'(exponent) + offset, fraction, {FRAC_PAD{1'b0}}};
    end else if (fraction_zero) begin
      o_value = {sign, {(FP32_W - 1) {1'b0}}};
    end else begin
      o_value = {sign, subnormal_exponent, subnormal_fraction, {FRAC_PAD{1'b0}}};
    end
  end

`ifndef SYNTHESIS
  a_nan_canonical :
  assert final ($isunknown({i_value, i_e5m2}) || !fp32_is_nan(o_value) || o_value == FP32_QNAN);

  // Every finite code lands on a normal number or a zero
  a_no_subnormal :
  assert final ($isunknown(
      {i_value, i_e5m2}
  ) || o_value[FP32_W-2:FP32_FRAC_W] != '0 || o_value[FP32_FRAC_W-1:0] == '0);
`endif

endmodule
