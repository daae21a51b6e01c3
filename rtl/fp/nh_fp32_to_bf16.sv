// FP32 to BF16, round to nearest even, combinational
module nh_fp32_to_bf16
  import nh_fp_pkg::*;
(
    input  logic [FP32_W-1:0] i_value,
    output logic [BF16_W-1:0] o_value
);

  localparam int DROP_W = FP32_W - BF16_W;

  fp32_t value;
  logic  value_nan;
  logic  round_bit;
  logic  sticky;
  logic  increment;

  // The carry of the rounding runs into the exponent, which also gives infinity
  always_comb begin
    value = i_value;
    value_nan = fp32_is_nan(value);
    round_bit = i_value[DROP_W-1];
    sticky = |i_value[DROP_W-2:0];
    increment = round_bit & (sticky | i_value[DROP_W]);

    if (value_nan) begin
      o_value = BF16_QNAN;
    end else begin
      o_value = {value.sign, i_value[FP32_W-2:DROP_W] + (BF16_W - 1)'(increment)};
    end
  end

`ifndef SYNTHESIS
  a_nan_canonical :
  assert final ($isunknown(
      i_value
  ) || o_value[BF16_W-2-:BF16_EXP_W] != FP32_EXP_MAX || o_value[BF16_FRAC_W-1:0] == '0 ||
      o_value == BF16_QNAN);
`endif

endmodule
