// FP32 square root, correctly rounded to nearest even, 14 stages
//
// We normalize the operand, make its exponent even by moving one bit into the
// significand, and take the integer root of the 50-bit radicand by restoring
// digit recurrence, two root bits per stage. The root has 25 bits, the last
// being the round bit. A root of a floating-point
// number is never exactly halfway between two FP32 values, so the round bit
// alone decides the rounding and no sticky bit is kept.
module nh_upd_sqrt
  import nh_fp_pkg::*;
#(
    parameter int LATENCY = 14
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic              i_valid,
    input logic [FP32_W-1:0] i_operand,

    output logic              o_valid,
    output logic [FP32_W-1:0] o_result
);

  localparam int ROOT_W = FP32_SIG_W + 1;
  localparam int RADICAND_W = 2 * ROOT_W - FP32_SIG_W;
  localparam int REMAINDER_W = ROOT_W + 1;
  localparam int TRIAL_W = REMAINDER_W + 2;
  localparam int PAIR_TRIAL_W = REMAINDER_W + 5;
  localparam int TRIPLE_W = ROOT_W + 2;
  localparam int STEP_STAGES = (ROOT_W - 1) / 2;
  localparam int EXP_SUM_W = FP32_EXP_W + 1;
  localparam int LZC_W = $clog2(FP32_SIG_W + 1);

  typedef struct packed {
    logic is_special;
    logic is_nan;
    logic is_inf;
    logic sign;
  } special_t;

  typedef struct packed {
    logic [REMAINDER_W-1:0] remainder;
    logic [ROOT_W-1:0]      root;
  } root_state_t;

  typedef struct packed {
    logic [FP32_EXP_W-1:0] exponent;
    special_t              special;
  } carry_t;

  // One restoring step: bring down two radicand bits, try root x 4 + 1
  function automatic root_state_t root_step(input root_state_t current, input logic [1:0] pair);
    logic [TRIAL_W-1:0] widened;
    logic [TRIAL_W-1:0] trial;
    widened = {current.remainder, pair};
    trial   = widened - {current.root, 2'b01};
    if (trial[TRIAL_W-1]) begin
      root_step.remainder = REMAINDER_W'(widened);
      root_step.root = {current.root[ROOT_W-2:0], 1'b0};
    end else begin
      root_step.remainder = REMAINDER_W'(trial);
      root_step.root = {current.root[ROOT_W-2:0], 1'b1};
    end
  endfunction

  // Two restoring steps at once. With x = 16 r + 4 p1 + p2 the second trial
  // is x - (8 q + 1) after a 0 and x - (24 q + 9) after a 1, so all three
  // subtractions start together when t = 3 q + 1 is kept beside the root.
  // Two chained steps met the clock by only 7 ps in synthesis.
  function automatic root_state_t root_pair(
      input root_state_t current, input logic [TRIPLE_W-1:0] triple, input logic [3:0] pairs);
    logic [PAIR_TRIAL_W-1:0] widened;
    logic [PAIR_TRIAL_W-1:0] once;
    logic [PAIR_TRIAL_W-1:0] twice_low;
    logic [PAIR_TRIAL_W-1:0] twice_high;
    logic                    first;
    logic [PAIR_TRIAL_W-1:0] partial;
    logic [PAIR_TRIAL_W-1:0] trial;
    logic                    second;
    widened = PAIR_TRIAL_W'({current.remainder, pairs});
    once = PAIR_TRIAL_W'({current.remainder, pairs[3:2]}) - PAIR_TRIAL_W'({current.root, 2'b01});
    twice_low = widened - PAIR_TRIAL_W'({current.root, 3'b001});
    twice_high = widened - PAIR_TRIAL_W'({triple, 3'b001});

    first = !once[PAIR_TRIAL_W-1];
    partial = first ? (once << 2) | PAIR_TRIAL_W'(pairs[1:0]) : widened;
    trial = first ? twice_high : twice_low;
    second = !trial[PAIR_TRIAL_W-1];

    root_pair.remainder = REMAINDER_W'(second ? trial : partial);
    root_pair.root = {current.root[ROOT_W-3:0], first, second};
  endfunction

  // 3 q + 1 for the root after two more bits, from t - 1, t and t + 1
  function automatic logic [TRIPLE_W-1:0] next_triple(input logic [TRIPLE_W-1:0] triple,
                                                      input logic [1:0] bits);
    case (bits)
      2'b00:   next_triple = TRIPLE_W'({triple - TRIPLE_W'(1), 2'b01});
      2'b01:   next_triple = TRIPLE_W'({triple, 2'b00});
      2'b10:   next_triple = TRIPLE_W'({triple, 2'b11});
      default: next_triple = TRIPLE_W'({triple + TRIPLE_W'(1), 2'b10});
    endcase
  endfunction

  // Stage 1: classify, normalize, first root bit
  fp32_t                      operand;
  fp_class_t                  operand_class;
  logic      [     LZC_W-1:0] leading_zeros;
  logic                       unused_significand_zero;
  logic      [FP32_SIG_W-1:0] normalized;
  logic      [ EXP_SUM_W-1:0] exponent_sum;
  logic      [RADICAND_W-1:0] radicand;
  carry_t                     carry_nxt;

  nh_fp_lzc #(
      .WIDTH(FP32_SIG_W)
  ) u_lzc (
      .i_value(fp32_significand(i_operand)),
      .o_count(leading_zeros),
      .o_zero (unused_significand_zero)
  );

  always_comb begin
    operand = i_operand;
    operand_class = fp32_class(operand);
    normalized = fp32_significand(operand) << leading_zeros;

    // Biased exponent plus the bias, halved, is the root's biased exponent
    exponent_sum = EXP_SUM_W'(fp32_exponent(operand)) + EXP_SUM_W'(FP32_BIAS) -
        EXP_SUM_W'(leading_zeros);
    carry_nxt.exponent = exponent_sum[EXP_SUM_W-1:1];

    carry_nxt.special.sign = operand.sign;
    carry_nxt.special.is_nan = operand_class.is_nan | (operand.sign & ~operand_class.is_zero);
    carry_nxt.special.is_inf = operand_class.is_inf;
    carry_nxt.special.is_special = carry_nxt.special.is_nan | operand_class.is_inf |
        operand_class.is_zero;

    // An even biased exponent moves one more bit into the radicand
    radicand = exponent_sum[0] ? {normalized, 2'b00} : {1'b0, normalized, 1'b0};
  end

  root_state_t                  first_state;
  root_state_t                  state_r     [STEP_STAGES+1];
  logic        [  TRIPLE_W-1:0] triple_r    [STEP_STAGES+1];
  logic        [RADICAND_W-1:0] radicand_r  [STEP_STAGES+1];
  carry_t                       carry_r     [STEP_STAGES+1];

  assign first_state = root_step('0, radicand[RADICAND_W-1-:2]);

  always_ff @(posedge i_clk) begin
    state_r[0] <= first_state;
    triple_r[0] <= first_state.root[0] ? TRIPLE_W'(4) : TRIPLE_W'(1);
    radicand_r[0] <= radicand << 2;
    carry_r[0] <= carry_nxt;
  end

  // Stages 2 to 13: two root bits each
  for (genvar stage = 0; stage < STEP_STAGES; stage++) begin : g_stage
    root_state_t next_state;

    assign next_state = root_pair(
        state_r[stage], triple_r[stage], radicand_r[stage][RADICAND_W-1-:4]
    );

    always_ff @(posedge i_clk) begin
      state_r[stage+1] <= next_state;
      triple_r[stage+1] <= next_triple(triple_r[stage], next_state.root[1:0]);
      radicand_r[stage+1] <= radicand_r[stage] << 4;
      carry_r[stage+1] <= carry_r[stage];
    end
  end

  // Stage 14: round and pack
  logic     [ FP32_EXP_W-1:0] root_exponent;
  logic     [FP32_FRAC_W-1:0] fraction;
  logic                       round_bit;
  special_t                   special;
  logic     [     FP32_W-2:0] rounded;
  logic     [     FP32_W-1:0] result_nxt;
  logic     [     FP32_W-1:0] result_r;

  always_comb begin
    root_exponent = carry_r[STEP_STAGES].exponent;
    fraction = state_r[STEP_STAGES].root[ROOT_W-2:1];
    round_bit = state_r[STEP_STAGES].root[0];
    special = carry_r[STEP_STAGES].special;
    rounded = {root_exponent, fraction} + (FP32_W - 1)'(round_bit);

    if (special.is_nan) begin
      result_nxt = FP32_QNAN;
    end else if (special.is_special) begin
      result_nxt = {special.sign, {FP32_EXP_W{special.is_inf}}, {FP32_FRAC_W{1'b0}}};
    end else begin
      result_nxt = {1'b0, rounded};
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
    if (LATENCY != STEP_STAGES + 2) begin
      $error("nh_upd_sqrt has a fixed latency of %0d", STEP_STAGES + 2);
    end
  end

  // Operand of the result now at the output
  fp32_t                   operand_history    [LATENCY];
  logic      [LATENCY-1:0] valid_history;
  fp32_t                   operand_then;
  fp_class_t               operand_then_class;
  fp32_t                   result;
  logic                    nan_expected;
  logic                    result_nan;

  always_ff @(posedge i_clk) begin
    operand_history[0] <= i_operand;
    valid_history <= {valid_history[LATENCY-2:0], i_valid};
  end

  for (genvar stage = 1; stage < LATENCY; stage++) begin : g_history
    always_ff @(posedge i_clk) begin
      operand_history[stage] <= operand_history[stage-1];
    end
  end

  always_comb begin
    operand_then = operand_history[LATENCY-1];
    operand_then_class = fp32_class(operand_then);
    nan_expected = operand_then_class.is_nan | (operand_then.sign & ~operand_then_class.is_zero);
    result = o_result;
    result_nan = fp32_is_nan(result);
  end

  // The radicand is at least 2^48, so the root's top bit is always set
  a_root_top_bit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (valid_r[LATENCY-2] && !special.is_special) |-> state_r[STEP_STAGES].root[ROOT_W-1]);

  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_valid));

  a_valid_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> ##LATENCY o_valid);

  a_valid_from_input :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> valid_history[LATENCY-1]);

  a_result_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !$isunknown(o_result));

  // NaN exactly for a NaN or a negative non-zero operand, and only the canonical one
  a_nan_rule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid |-> (result_nan == nan_expected) && (!result_nan || o_result == FP32_QNAN));

  // Otherwise the sign is kept, which only a zero can show as negative
  a_sign_rule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_valid && !nan_expected) |-> result.sign == operand_then.sign);

  // The root of a finite non-zero number is a normal number
  a_root_normal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_valid && !nan_expected && !operand_then_class.is_zero && !operand_then_class.is_inf)
      |-> (result.exponent != '0) && (result.exponent != FP32_EXP_MAX));
`endif

endmodule
