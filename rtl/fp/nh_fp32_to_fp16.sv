// FP32 to FP16, round to nearest even with subnormals, combinational
module nh_fp32_to_fp16
  import nh_fp_pkg::*;
(
    input  logic [FP32_W-1:0] i_value,
    output logic [FP16_W-1:0] o_value
);

  // FP16 exponent of a normal FP32 input is its biased exponent less this
  localparam int EXP_OFFSET = FP32_BIAS - FP16_BIAS;
  localparam int HALF_SIG_W = FP16_FRAC_W + 1;
  localparam int DROP_NORMAL = FP32_FRAC_W - FP16_FRAC_W;
  localparam int DROP_MAX = FP32_SIG_W + 2;
  localparam int DROP_W = $clog2(DROP_MAX + 1);
  localparam int HALF_EXP_W = FP32_EXP_W + 1;
  localparam int PACK_W = FP16_W - 1;
  localparam int WIDE_W = 1 << DROP_W;

  fp32_t                        value;
  logic                         value_nan;
  logic                         value_inf;
  logic        [FP32_SIG_W-1:0] significand;
  logic signed [HALF_EXP_W-1:0] half_exponent;
  logic                         normal;
  logic                         overflow;
  logic        [    DROP_W-1:0] drop;
  logic        [    WIDE_W-1:0] significand_wide;
  logic        [HALF_SIG_W-1:0] kept;
  logic                         round_bit;
  logic                         sticky;
  logic                         increment;
  logic        [    PACK_W-1:0] packed_value;

  always_comb begin
    value = i_value;
    value_nan = fp32_is_nan(value);
    value_inf = (value.exponent == FP32_EXP_MAX) && !value_nan;
    significand = fp32_significand(value);
    half_exponent = $signed(HALF_EXP_W'(fp32_exponent(value))) - $signed(HALF_EXP_W'(EXP_OFFSET));
    normal = half_exponent >= 1;
    overflow = half_exponent >= $signed(HALF_EXP_W'(FP16_EXP_MAX));

    // Subnormal results drop one more bit per step below the normal range
    if (normal) begin
      drop = DROP_W'(DROP_NORMAL);
    end else if (half_exponent < $signed(HALF_EXP_W'(DROP_NORMAL + 1 - DROP_MAX))) begin
      drop = DROP_W'(DROP_MAX);
    end else begin
      drop = DROP_W'($signed(HALF_EXP_W'(DROP_NORMAL + 1)) - half_exponent);
    end

    significand_wide = WIDE_W'(significand);
    kept = HALF_SIG_W'(significand_wide >> drop);
    round_bit = significand_wide[drop-DROP_W'(1)];
    sticky = (significand_wide & ~({WIDE_W{1'b1}} << (drop - DROP_W'(1)))) != '0;
    increment = round_bit & (sticky | kept[0]);

    // The hidden bit and the rounding carry run into the exponent field
    packed_value = PACK_W'(kept) + PACK_W'(increment);
    if (normal) begin
      packed_value = packed_value + (PACK_W'(half_exponent - 1) << FP16_FRAC_W);
    end

    if (value_nan) begin
      o_value = FP16_QNAN;
    end else if (value_inf || overflow) begin
      o_value = {value.sign, FP16_EXP_MAX, {FP16_FRAC_W{1'b0}}};
    end else begin
      o_value = {value.sign, packed_value};
    end
  end

`ifndef SYNTHESIS
  a_nan_canonical :
  assert final ($isunknown(
      i_value
  ) || o_value[FP16_W-2-:FP16_EXP_W] != FP16_EXP_MAX || o_value[FP16_FRAC_W-1:0] == '0 ||
      o_value == FP16_QNAN);
`endif

endmodule
