// Formal harness for nh_carry_select_add against the plain sum
module nh_fv_csadd #(
    parameter int WIDTH = 78,
    parameter int LOW_W = 27,
    parameter int MID_W = 24
) (
    input logic             i_clk,
    input logic [WIDTH-1:0] i_a,
    input logic [WIDTH-1:0] i_b,
    input logic             i_carry
);

  logic [WIDTH-1:0] sum;
  logic             carry;

  nh_carry_select_add #(
      .WIDTH(WIDTH),
      .LOW_W(LOW_W),
      .MID_W(MID_W)
  ) u_dut (
      .i_a    (i_a),
      .i_b    (i_b),
      .i_carry(i_carry),
      .o_sum  (sum),
      .o_carry(carry)
  );

  // Reference sum
  logic [WIDTH:0] expected;

  assign expected = {1'b0, i_a} + {1'b0, i_b} + (WIDTH + 1)'(i_carry);

`ifdef FORMAL
  always_comb begin
    a_sum : assert (sum == expected[WIDTH-1:0]);
    a_carry : assert (carry == expected[WIDTH]);
  end

  always_comb begin
    c_ripple_through : cover (i_carry && (i_a ^ i_b) == '1 && carry);
    c_all_ones : cover (i_a == '1 && i_b == '1 && i_carry && sum == '1 && carry);
  end
`else
  a_sum :
  assert property (@(posedge i_clk) sum == expected[WIDTH-1:0])
  else $error("nh_fv_csadd: %h + %h + %b gave %h", i_a, i_b, i_carry, {carry, sum});

  a_carry :
  assert property (@(posedge i_clk) carry == expected[WIDTH])
  else $error("nh_fv_csadd: %h + %h + %b gave %h", i_a, i_b, i_carry, {carry, sum});
`endif

endmodule
