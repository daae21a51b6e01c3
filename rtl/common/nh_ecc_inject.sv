// ECC error injection. While armed, the next RAM write gets one bit (or two
// adjacent bits, wrapping at the top) flipped, and o_done tells the register
// block in the following cycle so it can disarm. One arming flips exactly one
// write, because a used flag blocks further writes until i_arm drops.
module nh_ecc_inject #(
    parameter  int WIDTH = 72,
    localparam int BIT_W = (WIDTH > 1) ? $clog2(WIDTH) : 1
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_arm,
    input  logic             i_double,
    input  logic [BIT_W-1:0] i_bit,
    input  logic             i_we,
    output logic [WIDTH-1:0] o_flip,
    output logic             o_done
);

  logic             used_r;
  logic             used_nxt;
  logic             done_r;
  logic             inject;
  logic [WIDTH-1:0] first_bit;
  logic [WIDTH-1:0] second_bit;

  assign inject = i_arm && !used_r && i_we;

  // Flip mask
  always_comb begin
    for (int bit_index = 0; bit_index < WIDTH; bit_index++) begin
      first_bit[bit_index] = int'(i_bit) == bit_index;
    end
  end

  if (WIDTH > 1) begin : g_wrap
    assign second_bit = {first_bit[WIDTH-2:0], first_bit[WIDTH-1]};
  end else begin : g_one_bit
    assign second_bit = first_bit;
  end

  assign o_flip   = inject ? (first_bit | (i_double ? second_bit : '0)) : '0;

  // Used flag, cleared when the register block disarms
  assign used_nxt = i_arm && (used_r || i_we);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      used_r <= 1'b0;
      done_r <= 1'b0;
    end else begin
      used_r <= used_nxt;
      done_r <= inject;
    end
  end

  assign o_done = done_r;

`ifndef SYNTHESIS
  a_bit_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_arm |-> int'(i_bit) < WIDTH)
  else $error("nh_ecc_inject: bit %0d beyond width %0d", i_bit, WIDTH);

  a_flip_on_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_flip != '0) |-> i_we && i_arm)
  else $error("nh_ecc_inject: flip without an armed write");

  a_flip_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(o_flip) <= 2)
  else $error("nh_ecc_inject: more than two bits flipped");

  a_once_per_arm :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |-> !inject)
  else $error("nh_ecc_inject: second injection in one arming");

  a_done_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) inject |=> o_done)
  else $error("nh_ecc_inject: injection without done");
`endif

endmodule
