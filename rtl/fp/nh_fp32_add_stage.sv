// Back end of the FP32 fused multiply-add, shared by nh_fp32_fma and
// nh_fp32_dequant. It takes an exact product and an addend already aligned in
// the window, registers them, and forms the sum and both differences in one
// stage. The borrow of the forward difference picks one of them in the next
// stage, and nh_fp32_round normalizes and rounds in the two after that.
//
// A ripple adder across the product's bits only just fits the cycle, so each
// of the three adders is cut into carry-select blocks at the middle and the
// top of the product.
module nh_fp32_add_stage
  import nh_fp_pkg::*;
#(
    parameter int PROD_W   = 2 * FP32_SIG_W,
    parameter int PROD_LSB = 3,
    parameter int WINDOW_W = 78
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_hold,

    input logic                 i_valid,
    input logic                 i_prod_sign,
    input logic                 i_addend_sign,
    input logic [   PROD_W-1:0] i_product,
    input logic [ WINDOW_W-1:0] i_addend,
    input logic [RND_EXP_W-1:0] i_exponent,
    input logic                 i_special,
    input logic [   FP32_W-1:0] i_special_value,

    output logic              o_valid,
    output logic [FP32_W-1:0] o_result
);

  typedef struct packed {
    logic                 prod_sign;
    logic                 addend_sign;
    logic [PROD_W-1:0]    product;
    logic [WINDOW_W-1:0]  addend;
    logic [RND_EXP_W-1:0] exponent;
    logic                 special;
    logic [FP32_W-1:0]    special_value;
  } align_stage_t;

  typedef struct packed {
    logic [WINDOW_W-1:0]  forward;
    logic [WINDOW_W-1:0]  backward;
    logic                 use_backward;
    logic                 prod_sign;
    logic                 addend_sign;
    logic [RND_EXP_W-1:0] exponent;
    logic                 special;
    logic [FP32_W-1:0]    special_value;
  } add_stage_t;

  // Align register
  align_stage_t align_nxt;
  align_stage_t align_r;
  logic         align_valid_r;

  always_comb begin
    align_nxt.prod_sign = i_prod_sign;
    align_nxt.addend_sign = i_addend_sign;
    align_nxt.product = i_product;
    align_nxt.addend = i_addend;
    align_nxt.exponent = i_exponent;
    align_nxt.special = i_special;
    align_nxt.special_value = i_special_value;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      align_valid_r <= 1'b0;
    end else if (!i_hold) begin
      align_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_hold) begin
      align_r <= align_nxt;
    end
  end

  // Add, and subtract both ways
  localparam int LOW_W = PROD_LSB + PROD_W / 2;
  localparam int MID_W = PROD_W - PROD_W / 2;

  logic       [WINDOW_W-1:0] product_placed;
  logic       [WINDOW_W-1:0] sum;
  logic                      sum_carry;
  logic       [WINDOW_W-1:0] prod_minus_addend;
  logic                      prod_no_borrow;
  logic       [WINDOW_W-1:0] addend_minus_prod;
  logic                      addend_no_borrow;
  logic                      subtract;
  add_stage_t                add_nxt;

  assign product_placed = WINDOW_W'(align_r.product) << PROD_LSB;

  nh_carry_select_add #(
      .WIDTH(WINDOW_W),
      .LOW_W(LOW_W),
      .MID_W(MID_W)
  ) u_sum (
      .i_a    (product_placed),
      .i_b    (align_r.addend),
      .i_carry(1'b0),
      .o_sum  (sum),
      .o_carry(sum_carry)
  );

  nh_carry_select_add #(
      .WIDTH(WINDOW_W),
      .LOW_W(LOW_W),
      .MID_W(MID_W)
  ) u_prod_minus_addend (
      .i_a    (product_placed),
      .i_b    (~align_r.addend),
      .i_carry(1'b1),
      .o_sum  (prod_minus_addend),
      .o_carry(prod_no_borrow)
  );

  nh_carry_select_add #(
      .WIDTH(WINDOW_W),
      .LOW_W(LOW_W),
      .MID_W(MID_W)
  ) u_addend_minus_prod (
      .i_a    (align_r.addend),
      .i_b    (~product_placed),
      .i_carry(1'b1),
      .o_sum  (addend_minus_prod),
      .o_carry(addend_no_borrow)
  );

  always_comb begin
    subtract = align_r.prod_sign ^ align_r.addend_sign;

    // The borrow picks the difference in the next stage, off this one's adders
    add_nxt.forward = subtract ? prod_minus_addend : sum;
    add_nxt.backward = addend_minus_prod;
    add_nxt.use_backward = subtract && !prod_no_borrow;
    add_nxt.prod_sign = align_r.prod_sign;
    add_nxt.addend_sign = align_r.addend_sign;
    add_nxt.exponent = align_r.exponent;
    add_nxt.special = align_r.special;
    add_nxt.special_value = align_r.special_value;
  end

  add_stage_t add_r;
  logic       add_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      add_valid_r <= 1'b0;
    end else if (!i_hold) begin
      add_valid_r <= align_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_hold) begin
      add_r <= add_nxt;
    end
  end

  // Normalize and round
  nh_fp32_round #(
      .WIDTH(WINDOW_W)
  ) u_round (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_hold         (i_hold),
      .i_valid        (add_valid_r),
      .i_magnitude    (add_r.use_backward ? add_r.backward : add_r.forward),
      .i_exponent     (add_r.exponent),
      .i_sign         (add_r.use_backward ? add_r.addend_sign : add_r.prod_sign),
      .i_special      (add_r.special),
      .i_special_value(add_r.special_value),
      .o_valid        (o_valid),
      .o_result       (o_result)
  );

`ifndef SYNTHESIS
  // The sum never carries out of the window
  a_sum_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (align_valid_r && !align_r.special && !subtract) |-> !sum_carry);

  // At least one of the differences never borrows
  a_borrow_one_way :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    align_valid_r |-> (prod_no_borrow || addend_no_borrow));
`endif

endmodule
