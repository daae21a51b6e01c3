// Stand-in for the one-read one-write RAM wrapper in proofs. It keeps one word,
// at an address the solver picks (track_addr_r), and every other read returns a
// free value. A harness ties track_addr_r to the entry it follows, so a proof
// of that entry holds for every address without the solver carrying the array.
module nh_ram_1r1w #(
    parameter  int DEPTH      = 32,
    parameter  int WIDTH      = 32,
    parameter  bit HOLD_RDATA = 1'b1,
    localparam int ADDR_W     = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_re,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic [ WIDTH-1:0] o_rdata,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [ WIDTH-1:0] i_wdata
);

  logic [ADDR_W-1:0] track_addr_r;
  logic [ WIDTH-1:0] other_rdata;
  logic [ WIDTH-1:0] word_r;
  logic [ WIDTH-1:0] rdata_r;
  logic              read_r;

  // The tracked address has no reset and holds, so the solver picks its value
  // once. other_rdata is left undriven on purpose: the proof flow turns an
  // undriven net into a new free value in every cycle.
  always_ff @(posedge i_clk) begin
    track_addr_r <= track_addr_r;
  end

  // A read of the address written in the same cycle returns the old word, as
  // in the wrapper
  always_ff @(posedge i_clk) begin
    read_r <= i_re;
    if (i_we && i_waddr == track_addr_r) begin
      word_r <= i_wdata;
    end
    if (i_re) begin
      rdata_r <= (i_raddr == track_addr_r) ? word_r : other_rdata;
    end
  end

  // Without the hold the output means something only in the cycle after a read
  assign o_rdata = (HOLD_RDATA || read_r) ? rdata_r : other_rdata;

endmodule
