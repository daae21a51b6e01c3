// Mean scaling s x R x 2^-(33 + e), rounded once to FP32, four stages
//
// The 24 x 34 product is exact and sits at the bottom of a 72-bit window whose
// top 14 bits are zero, so the rounding tail can denormalize a result as far
// as the smallest subnormal without shifting right. Overflow cannot happen
// because R x 2^-33 is at most 1.
module nh_mean_scale
  import nh_fp_pkg::*;
#(
    parameter int LATENCY = 4
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_hold,

    input logic              i_valid,
    input logic [FP32_W-1:0] i_sum,
    input logic [      33:0] i_recip,
    input logic [       3:0] i_shift,

    output logic              o_valid,
    output logic [FP32_W-1:0] o_result
);

  localparam int RECIP_W = 34;
  localparam int RECIP_FRAC_W = 33;
  localparam int SPLIT = 17;
  localparam int PART_W = FP32_SIG_W + SPLIT;
  localparam int PROD_W = FP32_SIG_W + RECIP_W;
  localparam int WINDOW_W = 72;
  // Exponent of the window's top bit, biased less one, is es - e + EXP_OFFSET
  localparam int EXP_OFFSET = WINDOW_W - 2 - FP32_FRAC_W - RECIP_FRAC_W;

  typedef struct packed {
    logic [PART_W-1:0]    partial_low;
    logic [PART_W-1:0]    partial_high;
    logic [RND_EXP_W-1:0] exponent;
    logic                 sign;
    logic                 special;
    logic [FP32_W-1:0]    special_value;
  } mul_stage_t;

  typedef struct packed {
    logic [PROD_W-1:0]    product;
    logic [RND_EXP_W-1:0] exponent;
    logic                 sign;
    logic                 special;
    logic [FP32_W-1:0]    special_value;
  } sum_stage_t;

  // Stage 1: special sums and partial products
  fp32_t                       sum;
  fp_class_t                   sum_class;
  logic       [FP32_SIG_W-1:0] significand;
  mul_stage_t                  mul_nxt;

  always_comb begin
    sum = i_sum;
    sum_class = fp32_class(sum);
    significand = fp32_significand(sum);

    mul_nxt.special = sum_class.is_nan | sum_class.is_inf | sum_class.is_zero;
    mul_nxt.special_value = sum_class.is_nan ? FP32_QNAN : i_sum;
    mul_nxt.sign = sum.sign;
    mul_nxt.exponent = RND_EXP_W'(fp32_exponent(sum)) + RND_EXP_W'(EXP_OFFSET) -
        RND_EXP_W'(i_shift);
    mul_nxt.partial_low = significand * i_recip[SPLIT-1:0];
    mul_nxt.partial_high = significand * i_recip[RECIP_W-1:SPLIT];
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

  // Stage 2: sum the partial products
  sum_stage_t sum_nxt;

  always_comb begin
    sum_nxt.product = PROD_W'(mul_r.partial_low) + (PROD_W'(mul_r.partial_high) << SPLIT);
    sum_nxt.exponent = mul_r.exponent;
    sum_nxt.sign = mul_r.sign;
    sum_nxt.special = mul_r.special;
    sum_nxt.special_value = mul_r.special_value;
  end

  sum_stage_t sum_r;
  logic       sum_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sum_valid_r <= 1'b0;
    end else if (!i_hold) begin
      sum_valid_r <= mul_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_hold) begin
      sum_r <= sum_nxt;
    end
  end

  // Stages 3 and 4: normalize and round
  nh_fp32_round #(
      .WIDTH(WINDOW_W)
  ) u_round (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_hold         (i_hold),
      .i_valid        (sum_valid_r),
      .i_magnitude    (WINDOW_W'(sum_r.product)),
      .i_exponent     (sum_r.exponent),
      .i_sign         (sum_r.sign),
      .i_special      (sum_r.special),
      .i_special_value(sum_r.special_value),
      .o_valid        (o_valid),
      .o_result       (o_result)
  );

`ifndef SYNTHESIS
  initial begin
    if (LATENCY != 4) $error("nh_mean_scale has a fixed latency of 4");
  end

  a_recip_at_most_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_valid && !i_hold) |-> (i_recip <= RECIP_W'(1) << RECIP_FRAC_W));
`endif

endmodule
