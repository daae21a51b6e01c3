// Normalize and round an exact magnitude to FP32, two stages
//
// The producer hands over an exact magnitude and the biased exponent the
// window's top bit would have, less one. The first stage counts leading zeros
// but never past that exponent, so subnormal results come out denormalized and
// are rounded once like any other. The second stage rounds to nearest even.
// The carry of the rounding runs into the exponent field, which also yields
// infinity on overflow.
module nh_fp32_round
  import nh_fp_pkg::*;
#(
    parameter int WIDTH = 78
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_hold,

    input logic                 i_valid,
    input logic [    WIDTH-1:0] i_magnitude,
    input logic [RND_EXP_W-1:0] i_exponent,
    input logic                 i_sign,
    input logic                 i_special,
    input logic [   FP32_W-1:0] i_special_value,

    output logic              o_valid,
    output logic [FP32_W-1:0] o_result
);

  localparam int COUNT_W = $clog2(WIDTH + 1);
  localparam int ROUND_POS = WIDTH - FP32_SIG_W - 1;
  localparam int PACK_W = RND_EXP_W + FP32_FRAC_W;

  typedef struct packed {
    logic [WIDTH-1:0]     normalized;
    logic [RND_EXP_W-1:0] exponent;
    logic                 sign;
    logic                 zero;
    logic                 special;
    logic [FP32_W-1:0]    special_value;
  } norm_stage_t;

  // Subnormal boundary: the leading one may not move above bit WIDTH-1-exponent
  logic [WIDTH-1:0] boundary;
  always_comb begin
    boundary = '0;
    if (i_exponent <= RND_EXP_W'(WIDTH - 1)) begin
      boundary[WIDTH-1-int'(i_exponent)] = 1'b1;
    end
  end

  // Normalize
  logic [COUNT_W-1:0] shift;
  logic               magnitude_zero;
  logic               unused_bounded_zero;

  nh_fp_lzc #(
      .WIDTH(WIDTH)
  ) u_lzc (
      .i_value(i_magnitude | boundary),
      .o_count(shift),
      .o_zero (unused_bounded_zero)
  );

  assign magnitude_zero = (i_magnitude == '0);

  norm_stage_t norm_nxt;
  norm_stage_t norm_r;
  logic        norm_valid_r;

  always_comb begin
    norm_nxt.normalized    = i_magnitude << shift;
    norm_nxt.exponent      = i_exponent - RND_EXP_W'(shift);
    norm_nxt.sign          = i_sign;
    norm_nxt.zero          = magnitude_zero;
    norm_nxt.special       = i_special;
    norm_nxt.special_value = i_special_value;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      norm_valid_r <= 1'b0;
    end else if (!i_hold) begin
      norm_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_hold) begin
      norm_r <= norm_nxt;
    end
  end

  // Round to nearest even
  logic [FP32_SIG_W-1:0] significand;
  logic                  round_bit;
  logic                  sticky;
  logic                  increment;
  logic [    PACK_W-1:0] packed_value;
  logic                  overflow;
  logic [    FP32_W-1:0] result_nxt;

  always_comb begin
    significand = norm_r.normalized[WIDTH-1-:FP32_SIG_W];
    round_bit = norm_r.normalized[ROUND_POS];
    sticky = |norm_r.normalized[ROUND_POS-1:0];
    increment = round_bit & (sticky | significand[0]);
    packed_value = {norm_r.exponent, {FP32_FRAC_W{1'b0}}} + PACK_W'(significand) + PACK_W'(increment);
    overflow = packed_value[PACK_W-1:FP32_FRAC_W] >= RND_EXP_W'(FP32_EXP_MAX);

    if (norm_r.special) begin
      result_nxt = norm_r.special_value;
    end else if (norm_r.zero) begin
      result_nxt = '0;
    end else if (overflow) begin
      result_nxt = {norm_r.sign, FP32_EXP_MAX, {FP32_FRAC_W{1'b0}}};
    end else begin
      result_nxt = {norm_r.sign, packed_value[FP32_W-2:0]};
    end
  end

  logic              result_valid_r;
  logic [FP32_W-1:0] result_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      result_valid_r <= 1'b0;
    end else if (!i_hold) begin
      result_valid_r <= norm_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_hold) begin
      result_r <= result_nxt;
    end
  end

  assign o_valid  = result_valid_r;
  assign o_result = result_r;

`ifndef SYNTHESIS
  // The boundary keeps the exponent from going negative
  property p_exponent_in_range;
    @(posedge i_clk) disable iff (!i_rst_n)
      (i_valid && !i_hold && !i_special && !magnitude_zero) |-> (RND_EXP_W'(shift) <= i_exponent);
  endproperty
  a_exponent_in_range :
  assert property (p_exponent_in_range);

  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_valid));
`endif

endmodule
