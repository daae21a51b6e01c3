// FP32 fused multiply-add r = a * b + c with one rounding, five stages
//
// We keep the product where it lands and shift c against it in a 78-bit
// window. c starts two bits above the product's top and moves right by the
// exponent difference. Bits of c that fall off the bottom are jammed into bit
// 0, which the product never reaches, so the sum is rounded to odd there and
// the single rounding that follows is still correct. Zero products,
// infinities and NaNs bypass the datapath, and so does maximumNumber(a, c),
// which the reducer selects with i_max.
module nh_fp32_fma
  import nh_fp_pkg::*;
#(
    parameter int LATENCY = 5
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_hold,

    input logic              i_valid,
    input logic              i_max,
    input logic [FP32_W-1:0] i_a,
    input logic [FP32_W-1:0] i_b,
    input logic [FP32_W-1:0] i_c,

    output logic              o_valid,
    output logic [FP32_W-1:0] o_result
);

  // Window layout: product at [PROD_LSB+47:PROD_LSB], c at most at [76:53]
  localparam int WINDOW_W = 78;
  localparam int PROD_W = 2 * FP32_SIG_W;
  localparam int PROD_LSB = 3;
  localparam int ADDEND_TOP_LSB = PROD_LSB + PROD_W + 2;
  localparam int SHIFT_W = 7;
  localparam int SHIFT_MAX = WINDOW_W - 1;
  localparam int SPLIT = FP32_SIG_W / 2;
  localparam int PARTIAL_W = FP32_SIG_W + SPLIT;
  localparam int EXP_SUM_W = RND_EXP_W + 1;
  // Shift of c below its top position is ea + eb - ec - SHIFT_OFFSET (biased)
  localparam int SHIFT_OFFSET = FP32_BIAS + FP32_FRAC_W - (ADDEND_TOP_LSB - PROD_LSB);
  // Exponent of the window's top bit, biased less one, is ea + eb - PROD_EXP_OFFSET
  localparam int PROD_EXP_OFFSET = FP32_BIAS + 2 * FP32_FRAC_W + PROD_LSB - WINDOW_W + 2;

  typedef struct packed {
    logic                  prod_sign;
    logic                  addend_sign;
    logic [PARTIAL_W-1:0]  partial_low;
    logic [PARTIAL_W-1:0]  partial_high;
    logic [FP32_SIG_W-1:0] addend;
    logic [SHIFT_W-1:0]    shift;
    logic [RND_EXP_W-1:0]  exponent;
    logic                  special;
    logic [FP32_W-1:0]     special_value;
  } mul_stage_t;

  // Stage 1: unpack, special cases, partial products, shift amount
  fp32_t a;
  fp32_t b;
  fp32_t c;
  fp_class_t a_class;
  fp_class_t b_class;
  fp_class_t c_class;
  logic [FP32_SIG_W-1:0] a_sig;
  logic [FP32_SIG_W-1:0] b_sig;
  logic prod_sign;
  logic prod_inf;
  logic prod_zero;
  logic invalid;
  logic [EXP_SUM_W-1:0] prod_exp;
  logic signed [EXP_SUM_W:0] shift_raw;
  logic addend_on_top;
  logic [FP32_W-1:0] max_value;
  mul_stage_t mul_nxt;

  nh_fp32_max u_max (
      .i_a  (i_a),
      .i_b  (i_c),
      .o_max(max_value)
  );

  always_comb begin
    a = i_a;
    b = i_b;
    c = i_c;
    a_class = fp32_class(a);
    b_class = fp32_class(b);
    c_class = fp32_class(c);
    a_sig = fp32_significand(a);
    b_sig = fp32_significand(b);

    prod_sign = a.sign ^ b.sign;
    prod_inf = a_class.is_inf | b_class.is_inf;
    prod_zero = a_class.is_zero | b_class.is_zero;
    invalid = a_class.is_nan | b_class.is_nan | c_class.is_nan
            | (a_class.is_inf & b_class.is_zero) | (b_class.is_inf & a_class.is_zero)
            | (prod_inf & c_class.is_inf & (prod_sign != c.sign));

    mul_nxt.special = 1'b1;
    if (i_max) begin
      mul_nxt.special_value = max_value;
    end else if (invalid) begin
      mul_nxt.special_value = FP32_QNAN;
    end else if (prod_inf) begin
      mul_nxt.special_value = {prod_sign, FP32_EXP_MAX, {FP32_FRAC_W{1'b0}}};
    end else if (c_class.is_inf) begin
      mul_nxt.special_value = c;
    end else if (prod_zero && c_class.is_zero) begin
      mul_nxt.special_value = {prod_sign & c.sign, {(FP32_W - 1) {1'b0}}};
    end else if (prod_zero) begin
      mul_nxt.special_value = c;
    end else begin
      mul_nxt.special = 1'b0;
      mul_nxt.special_value = c;
    end

    prod_exp = EXP_SUM_W'(fp32_exponent(a)) + EXP_SUM_W'(fp32_exponent(b));
    shift_raw = $signed({1'b0, prod_exp}) - $signed((EXP_SUM_W + 1)'(fp32_exponent(c))) -
        $signed((EXP_SUM_W + 1)'(SHIFT_OFFSET));
    addend_on_top = shift_raw < 0;

    if (addend_on_top) begin
      mul_nxt.shift = '0;
      mul_nxt.exponent = RND_EXP_W'(fp32_exponent(c));
    end else begin
      mul_nxt.shift = (shift_raw > $signed((EXP_SUM_W + 1)'(SHIFT_MAX))) ? SHIFT_W'(SHIFT_MAX) :
          SHIFT_W'(shift_raw);
      mul_nxt.exponent = RND_EXP_W'(prod_exp - EXP_SUM_W'(PROD_EXP_OFFSET));
    end

    mul_nxt.prod_sign = prod_sign;
    mul_nxt.addend_sign = c.sign;
    mul_nxt.partial_low = a_sig * b_sig[SPLIT-1:0];
    mul_nxt.partial_high = a_sig * b_sig[FP32_SIG_W-1:SPLIT];
    mul_nxt.addend = fp32_significand(c);
  end

  mul_stage_t mul_r;
  logic       mul_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mul_valid_r <= 1'b0;
    end else if (!i_hold) begin
      mul_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_hold) begin
      mul_r <= mul_nxt;
    end
  end

  // Stage 2: sum the partial products, align c with a jammed bit 0
  logic [WINDOW_W-1:0] addend_top;
  logic [WINDOW_W-1:0] addend_shifted;
  logic [WINDOW_W-1:0] addend_lost;
  logic [  PROD_W-1:0] product;
  logic [WINDOW_W-1:0] addend;

  always_comb begin
    addend_top = WINDOW_W'(mul_r.addend) << ADDEND_TOP_LSB;
    addend_shifted = addend_top >> mul_r.shift;
    addend_lost = addend_top & ~(WINDOW_W'('1) << mul_r.shift);

    product = PROD_W'(mul_r.partial_low) + (PROD_W'(mul_r.partial_high) << SPLIT);
    addend = addend_shifted | WINDOW_W'(addend_lost != '0);
  end

  // Stage 3 adds, stages 4 and 5 normalize and round
  nh_fp32_add_stage #(
      .PROD_W  (PROD_W),
      .PROD_LSB(PROD_LSB),
      .WINDOW_W(WINDOW_W)
  ) u_add (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_hold         (i_hold),
      .i_valid        (mul_valid_r),
      .i_prod_sign    (mul_r.prod_sign),
      .i_addend_sign  (mul_r.addend_sign),
      .i_product      (product),
      .i_addend       (addend),
      .i_exponent     (mul_r.exponent),
      .i_special      (mul_r.special),
      .i_special_value(mul_r.special_value),
      .o_valid        (o_valid),
      .o_result       (o_result)
  );

`ifndef SYNTHESIS
  initial begin
    if (LATENCY != 5) $error("nh_fp32_fma has a fixed latency of 5");
  end

  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_valid));
`endif

endmodule
