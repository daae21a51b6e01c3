// FP32 division a / b, correctly rounded to nearest even, 16 stages
//
// Both significands are normalized first, so their quotient lies in (1/2, 2).
// Restoring division then gives 26 quotient bits, two per stage, and the final
// remainder becomes the sticky bit. Each stage makes its three trial
// subtractions (r - d, 2r - d and 2r - 3d) side by side and picks two bits
// from their signs, because two chained 25-bit steps missed 400 MHz at the
// slow corner by 16 ps in synthesis. A quotient below the normal range is
// shifted right with every lost bit jammed into the sticky bit, so a
// subnormal result is rounded once, at its own position, by the last stage.
module nh_upd_div
  import nh_fp_pkg::*;
#(
    parameter int LATENCY = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic              i_valid,
    input logic [FP32_W-1:0] i_a,
    input logic [FP32_W-1:0] i_b,

    output logic              o_valid,
    output logic [FP32_W-1:0] o_result
);

  localparam int QUOTIENT_W = FP32_SIG_W + 2;
  localparam int REMAINDER_W = FP32_SIG_W + 1;
  localparam int TRIPLE_W = FP32_SIG_W + 2;
  localparam int TRIAL_W = REMAINDER_W + 2;
  localparam int STEP_STAGES = QUOTIENT_W / 2;
  localparam int EXP_W = 10;
  localparam int LZC_W = $clog2(FP32_SIG_W + 1);
  // Significand, guard bit and two sticky bits
  localparam int WINDOW_W = FP32_SIG_W + 3;
  localparam int SHIFT_W = $clog2(WINDOW_W + 1);

  typedef struct packed {
    logic is_special;
    logic is_nan;
    logic is_inf;
    logic sign;
  } special_t;

  typedef struct packed {
    logic [REMAINDER_W-1:0] remainder;
    logic [QUOTIENT_W-1:0]  quotient;
  } divide_state_t;

  typedef struct packed {
    logic signed [EXP_W-1:0] exponent;
    special_t                special;
  } carry_t;

  typedef struct packed {
    logic [WINDOW_W-1:0]   window;
    logic [FP32_EXP_W-1:0] exponent;
    logic                  overflow;
    special_t              special;
  } align_stage_t;

  // Two restoring steps, each subtracting the divisor if it fits, then shifting
  function automatic divide_state_t divide_pair(input divide_state_t current,
                                                input logic [FP32_SIG_W-1:0] divisor,
                                                input logic [TRIPLE_W-1:0] triple);
    logic [TRIAL_W-1:0] doubled;
    logic [TRIAL_W-1:0] once;
    logic [TRIAL_W-1:0] twice_low;
    logic [TRIAL_W-1:0] twice_high;
    logic               first;
    logic [TRIAL_W-1:0] partial;
    logic [TRIAL_W-1:0] trial;
    logic               second;
    doubled = TRIAL_W'(current.remainder) << 1;
    once = TRIAL_W'(current.remainder) - TRIAL_W'(divisor);
    twice_low = doubled - TRIAL_W'(divisor);
    twice_high = doubled - TRIAL_W'(triple);

    first = !once[TRIAL_W-1];
    partial = first ? once << 1 : doubled;
    trial = first ? twice_high : twice_low;
    second = !trial[TRIAL_W-1];

    divide_pair.remainder = REMAINDER_W'((second ? trial : partial) << 1);
    divide_pair.quotient = {current.quotient[QUOTIENT_W-3:0], first, second};
  endfunction

  // Stage 1: classify, normalize both significands
  fp32_t                      a;
  fp32_t                      b;
  fp_class_t                  a_class;
  fp_class_t                  b_class;
  logic      [     LZC_W-1:0] a_zeros;
  logic      [     LZC_W-1:0] b_zeros;
  logic                       unused_a_zero;
  logic                       unused_b_zero;
  logic      [FP32_SIG_W-1:0] a_normalized;
  logic      [FP32_SIG_W-1:0] b_normalized;
  logic      [  TRIPLE_W-1:0] b_triple;
  carry_t                     carry_nxt;

  nh_fp_lzc #(
      .WIDTH(FP32_SIG_W)
  ) u_a_lzc (
      .i_value(fp32_significand(i_a)),
      .o_count(a_zeros),
      .o_zero (unused_a_zero)
  );

  nh_fp_lzc #(
      .WIDTH(FP32_SIG_W)
  ) u_b_lzc (
      .i_value(fp32_significand(i_b)),
      .o_count(b_zeros),
      .o_zero (unused_b_zero)
  );

  always_comb begin
    a = i_a;
    b = i_b;
    a_class = fp32_class(a);
    b_class = fp32_class(b);
    a_normalized = fp32_significand(a) << a_zeros;
    b_normalized = fp32_significand(b) << b_zeros;
    // 3d from the raw significand, so the add runs beside the zero count
    b_triple = (TRIPLE_W'(fp32_significand(b)) + (TRIPLE_W'(fp32_significand(b)) << 1)) << b_zeros;

    carry_nxt.special.sign = a.sign ^ b.sign;
    carry_nxt.special.is_nan = a_class.is_nan | b_class.is_nan
                              | (a_class.is_zero & b_class.is_zero)
                              | (a_class.is_inf & b_class.is_inf);
    carry_nxt.special.is_inf = a_class.is_inf | b_class.is_zero;
    carry_nxt.special.is_special = a_class.is_nan | b_class.is_nan | a_class.is_inf
                                  | b_class.is_inf | a_class.is_zero | b_class.is_zero;

    // Biased exponent of a quotient in [1, 2)
    carry_nxt.exponent = $signed(EXP_W'(fp32_exponent(a))) - $signed(EXP_W'(a_zeros)) -
        $signed(EXP_W'(fp32_exponent(b))) + $signed(EXP_W'(b_zeros)) + $signed(EXP_W'(FP32_BIAS));
  end

  divide_state_t                  state_r  [STEP_STAGES+1];
  logic          [FP32_SIG_W-1:0] divisor_r[STEP_STAGES+1];
  logic          [  TRIPLE_W-1:0] triple_r [STEP_STAGES+1];
  carry_t                         carry_r  [STEP_STAGES+1];

  always_ff @(posedge i_clk) begin
    state_r[0]   <= {REMAINDER_W'(a_normalized), QUOTIENT_W'(0)};
    divisor_r[0] <= b_normalized;
    triple_r[0]  <= b_triple;
    carry_r[0]   <= carry_nxt;
  end

  // Stages 2 to 14: two quotient bits each
  for (genvar stage = 0; stage < STEP_STAGES; stage++) begin : g_stage
    always_ff @(posedge i_clk) begin
      state_r[stage+1]   <= divide_pair(state_r[stage], divisor_r[stage], triple_r[stage]);
      divisor_r[stage+1] <= divisor_r[stage];
      triple_r[stage+1]  <= triple_r[stage];
      carry_r[stage+1]   <= carry_r[stage];
    end
  end

  // Stage 15: normalize to [1, 2), shift a subnormal quotient right
  logic         [QUOTIENT_W-1:0] quotient;
  logic                          inexact;
  logic         [  WINDOW_W-1:0] normalized;
  logic signed  [     EXP_W-1:0] exponent;
  logic         [   SHIFT_W-1:0] shift;
  logic         [  WINDOW_W-1:0] lost;
  align_stage_t                  align_nxt;
  align_stage_t                  align_r;

  always_comb begin
    quotient = state_r[STEP_STAGES].quotient;
    inexact  = state_r[STEP_STAGES].remainder != '0;

    if (quotient[QUOTIENT_W-1]) begin
      normalized = {quotient, inexact};
      exponent   = carry_r[STEP_STAGES].exponent;
    end else begin
      normalized = {quotient[QUOTIENT_W-2:0], inexact, 1'b0};
      exponent   = carry_r[STEP_STAGES].exponent - EXP_W'(1);
    end

    if (exponent >= 1) begin
      shift = '0;
    end else if (exponent > $signed(EXP_W'(-WINDOW_W))) begin
      shift = SHIFT_W'(1 - exponent);
    end else begin
      shift = SHIFT_W'(WINDOW_W);
    end
    lost = normalized & ~({WINDOW_W{1'b1}} << shift);

    align_nxt.window = (normalized >> shift) | WINDOW_W'(lost != '0);
    align_nxt.exponent = (exponent >= 1) ? FP32_EXP_W'(exponent) : '0;
    align_nxt.overflow = exponent >= $signed(EXP_W'(FP32_EXP_MAX));
    align_nxt.special = carry_r[STEP_STAGES].special;
  end

  always_ff @(posedge i_clk) begin
    align_r <= align_nxt;
  end

  // Stage 16: round to nearest even, carry into the exponent
  logic                  guard;
  logic                  sticky;
  logic                  increment;
  logic     [FP32_W-2:0] rounded;
  logic     [FP32_W-1:0] result_nxt;
  logic     [FP32_W-1:0] result_r;
  special_t              special;

  always_comb begin
    special = align_r.special;
    guard = align_r.window[2];
    sticky = |align_r.window[1:0];
    increment = guard & (sticky | align_r.window[3]);
    rounded = {align_r.exponent, align_r.window[WINDOW_W-2:3]} + (FP32_W - 1)'(increment);

    if (special.is_nan) begin
      result_nxt = FP32_QNAN;
    end else if (special.is_special) begin
      result_nxt = {special.sign, {FP32_EXP_W{special.is_inf}}, {FP32_FRAC_W{1'b0}}};
    end else if (align_r.overflow) begin
      result_nxt = {special.sign, FP32_EXP_MAX, {FP32_FRAC_W{1'b0}}};
    end else begin
      result_nxt = {special.sign, rounded};
    end
  end

  always_ff @(posedge i_clk) begin
    result_r <= result_nxt;
  end

  // Valid pipeline
  logic [LATENCY-1:0] valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[LATENCY-2:0], i_valid};
    end
  end

  assign o_valid  = valid_r[LATENCY-1];
  assign o_result = result_r;

`ifndef SYNTHESIS
  initial begin
    if (LATENCY != STEP_STAGES + 3) begin
      $error("nh_upd_div has a fixed latency of %0d", STEP_STAGES + 3);
    end
  end

  // Operands of the result now at the output
  fp32_t                   a_history     [LATENCY];
  fp32_t                   b_history     [LATENCY];
  logic      [LATENCY-1:0] valid_history;
  fp32_t                   a_then;
  fp32_t                   b_then;
  fp_class_t               a_then_class;
  fp_class_t               b_then_class;
  fp32_t                   result;
  logic                    nan_expected;
  logic                    result_nan;

  always_ff @(posedge i_clk) begin
    a_history[0]  <= i_a;
    b_history[0]  <= i_b;
    valid_history <= {valid_history[LATENCY-2:0], i_valid};
  end

  for (genvar stage = 1; stage < LATENCY; stage++) begin : g_history
    always_ff @(posedge i_clk) begin
      a_history[stage] <= a_history[stage-1];
      b_history[stage] <= b_history[stage-1];
    end
  end

  always_comb begin
    a_then = a_history[LATENCY-1];
    b_then = b_history[LATENCY-1];
    a_then_class = fp32_class(a_then);
    b_then_class = fp32_class(b_then);
    nan_expected = a_then_class.is_nan | b_then_class.is_nan
                 | (a_then_class.is_zero & b_then_class.is_zero)
                 | (a_then_class.is_inf & b_then_class.is_inf);
    result = o_result;
    result_nan = fp32_is_nan(result);
  end

  // A finite non-zero quotient leaves the steps with its top or next bit set
  a_quotient_normalizable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (valid_r[LATENCY-3] && !carry_r[STEP_STAGES].special.is_special)
      |-> (quotient[QUOTIENT_W-1:QUOTIENT_W-2] != '0));

  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_valid));

  a_valid_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> ##LATENCY o_valid);

  a_valid_from_input :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> valid_history[LATENCY-1]);

  a_result_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !$isunknown(o_result));

  // NaN exactly for a NaN operand, 0 / 0 and inf / inf, and only the canonical one
  a_nan_rule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid |-> (result_nan == nan_expected) && (!result_nan || o_result == FP32_QNAN));

  a_sign_rule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_valid && !nan_expected) |-> result.sign == (a_then.sign ^ b_then.sign));

  // inf / finite and finite non-zero / 0 give infinity, 0 / x and finite / inf give zero
  a_infinity_rule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_valid && !nan_expected && (a_then_class.is_inf || b_then_class.is_zero))
      |-> (result.exponent == FP32_EXP_MAX) && (result.fraction == '0));

  a_zero_rule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_valid && !nan_expected && (a_then_class.is_zero || b_then_class.is_inf))
      |-> (result.exponent == '0) && (result.fraction == '0));
`endif

endmodule
