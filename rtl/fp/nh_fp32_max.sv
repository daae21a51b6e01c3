// IEEE 754-2019 maximumNumber of two FP32 values, combinational
module nh_fp32_max
  import nh_fp_pkg::*;
(
    input  logic [FP32_W-1:0] i_a,
    input  logic [FP32_W-1:0] i_b,
    output logic [FP32_W-1:0] o_max
);

  fp32_t a;
  fp32_t b;
  logic  a_nan;
  logic  b_nan;
  logic  a_larger;

  always_comb begin
    a = i_a;
    b = i_b;
    a_nan = fp32_is_nan(a);
    b_nan = fp32_is_nan(b);

    // Sign-magnitude order, with +0 above -0
    if (a.sign != b.sign) begin
      a_larger = !a.sign;
    end else if (!a.sign) begin
      a_larger = (i_a[FP32_W-2:0] >= i_b[FP32_W-2:0]);
    end else begin
      a_larger = (i_a[FP32_W-2:0] <= i_b[FP32_W-2:0]);
    end

    if (a_nan && b_nan) begin
      o_max = FP32_QNAN;
    end else if (a_nan) begin
      o_max = i_b;
    end else if (b_nan) begin
      o_max = i_a;
    end else begin
      o_max = a_larger ? i_a : i_b;
    end
  end

`ifndef SYNTHESIS
  // The result is one of the operands or the canonical NaN
  a_result_is_operand :
  assert final ($isunknown({i_a, i_b}) || o_max == i_a || o_max == i_b || o_max == FP32_QNAN);
`endif

endmodule
