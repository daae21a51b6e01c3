// Behavior shared by the single-port fakeram simulation models
module nh_fakeram_model #(
    parameter  int DEPTH  = 256,
    parameter  int WIDTH  = 32,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              ce_in,
    input  logic              we_in,
    input  logic [ADDR_W-1:0] addr_in,
    input  logic [ WIDTH-1:0] wd_in,
    output logic [ WIDTH-1:0] rd_out
);

  logic [WIDTH-1:0] mem[DEPTH];

  // The Liberty file times rd_out from clk after a read and says nothing about
  // it on other cycles, so we make it unknown then. A wrapper that counted on
  // the macro holding its output would read garbage here.
  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end
    if (ce_in && !we_in) begin
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= 'x;
    end
  end

`ifndef SYNTHESIS
  a_known_control :
  assert property (@(posedge clk) !$isunknown(ce_in) && (!ce_in || !$isunknown({we_in, addr_in})))
  else $error("%m: unknown enable, write enable or address");
`endif

endmodule
