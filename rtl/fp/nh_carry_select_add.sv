// Adder in three carry-select blocks
//
// The low block ripples from the carry in. The middle and high blocks are
// each added twice, for a carry in of zero and of one, and the carry out of
// the block below picks one sum, so the longest chain is that of one block
// plus two selects.
module nh_carry_select_add #(
    parameter int WIDTH = 78,
    parameter int LOW_W = 27,
    parameter int MID_W = 24
) (
    input  logic [WIDTH-1:0] i_a,
    input  logic [WIDTH-1:0] i_b,
    input  logic             i_carry,
    output logic [WIDTH-1:0] o_sum,
    output logic             o_carry
);

  localparam int HIGH_W = WIDTH - LOW_W - MID_W;
  localparam int MID_LSB = LOW_W;
  localparam int HIGH_LSB = LOW_W + MID_W;

  logic [ LOW_W:0] low;
  logic [ MID_W:0] mid_zero;
  logic [ MID_W:0] mid_one;
  logic [HIGH_W:0] high_zero;
  logic [HIGH_W:0] high_one;
  logic            mid_carry;
  logic            high_carry;

  // Block sums
  always_comb begin
    low = {1'b0, i_a[LOW_W-1:0]} + {1'b0, i_b[LOW_W-1:0]} + (LOW_W + 1)'(i_carry);
    mid_zero = {1'b0, i_a[HIGH_LSB-1:MID_LSB]} + {1'b0, i_b[HIGH_LSB-1:MID_LSB]};
    mid_one = {1'b0, i_a[HIGH_LSB-1:MID_LSB]} + {1'b0, i_b[HIGH_LSB-1:MID_LSB]} + (MID_W + 1)'(1);
    high_zero = {1'b0, i_a[WIDTH-1:HIGH_LSB]} + {1'b0, i_b[WIDTH-1:HIGH_LSB]};
    high_one = {1'b0, i_a[WIDTH-1:HIGH_LSB]} + {1'b0, i_b[WIDTH-1:HIGH_LSB]} + (HIGH_W + 1)'(1);
  end

  // Carry selects
  always_comb begin
    mid_carry = low[LOW_W];
    high_carry = mid_carry ? mid_one[MID_W] : mid_zero[MID_W];
    o_sum[LOW_W-1:0] = low[LOW_W-1:0];
    o_sum[HIGH_LSB-1:MID_LSB] = mid_carry ? mid_one[MID_W-1:0] : mid_zero[MID_W-1:0];
    o_sum[WIDTH-1:HIGH_LSB] = high_carry ? high_one[HIGH_W-1:0] : high_zero[HIGH_W-1:0];
    o_carry = high_carry ? high_one[HIGH_W] : high_zero[HIGH_W];
  end

`ifndef SYNTHESIS
  initial begin
    if (LOW_W < 1 || MID_W < 1 || HIGH_W < 1) $error("nh_carry_select_add needs three blocks");
  end
`endif

endmodule
