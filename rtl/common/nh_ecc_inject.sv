// ECC error injection. While armed, the next RAM write gets one bit (or two
// adjacent bits, wrapping at the top) flipped, and o_done tells the register
// block in the following cycle so it can disarm. One arming flips exactly one
// write, because a used flag blocks further writes until i_arm drops.
module nh_ecc_inject #(
    parameter  int WIDTH   = 72,
    parameter  int FIELD_W = 11,
    localparam int BIT_W   = (WIDTH > 1) ? $clog2(WIDTH) : 1
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_arm,
    input  logic               i_double,
    input  logic [FIELD_W-1:0] i_bit,
    input  logic               i_we,
    output logic [  WIDTH-1:0] o_flip,
    output logic               o_done
);

  logic             used_r;
  logic             used_nxt;
  logic             done_r;
  logic             inject;
  logic [BIT_W-1:0] word_bit;
  logic [WIDTH-1:0] first_bit;
  logic [WIDTH-1:0] second_bit;

  assign inject   = i_arm && !used_r && i_we;

  // i_bit is the register's whole BIT field. Only its low bits that address
  // the word are used, and a bit number that still lies past WIDTH flips nothing.
  assign word_bit = BIT_W'(i_bit);

  if (FIELD_W > BIT_W) begin : g_field_high
    logic unused_field_high;
    assign unused_field_high = ^i_bit[FIELD_W-1:BIT_W];
  end

  // Flip mask
  always_comb begin
    for (int bit_index = 0; bit_index < WIDTH; bit_index++) begin
      first_bit[bit_index] = int'(word_bit) == bit_index;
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
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      inject && int'(word_bit) >= WIDTH |-> o_flip == '0)
  else $error("nh_ecc_inject: bit %0d beyond width %0d flipped", word_bit, WIDTH);

  a_bit_flipped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      inject && int'(word_bit) < WIDTH |-> o_flip[word_bit])
  else $error("nh_ecc_inject: bit %0d not flipped", word_bit);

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
