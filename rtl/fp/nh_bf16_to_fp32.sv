// BF16 to FP32, exact, combinational
module nh_bf16_to_fp32
  import nh_fp_pkg::*;
(
    input  logic [BF16_W-1:0] i_value,
    output logic [FP32_W-1:0] o_value
);

  bf16_t value;

  always_comb begin
    value = i_value;
    if (value.exponent == FP32_EXP_MAX && value.fraction != '0) begin
      o_value = FP32_QNAN;
    end else begin
      o_value = {value.sign, value.exponent, value.fraction, {(FP32_W - BF16_W) {1'b0}}};
    end
  end

`ifndef SYNTHESIS
  a_nan_canonical :
  assert final ($isunknown(i_value) || !fp32_is_nan(o_value) || o_value == FP32_QNAN);
`endif

endmodule
