// Read side of the RAM wrappers that tile macros in rows. It decodes the row
// of an address, keeps the row of the last read, and ORs that row's macro
// outputs into the read word. The macros define their output only in the
// cycle after a read, so with HOLD_RDATA the word is kept in flops from then on.
module nh_ram_read #(
    parameter int ROWS = 2,
    parameter int TILE_ADDR_W = 6,
    parameter int ADDR_W = 7,
    parameter int PAD_W = 32,
    parameter int WIDTH = 32,
    parameter bit HOLD_RDATA = 1'b1
) (
    input logic i_clk,

    // Row decode
    input  logic [ADDR_W-1:0] i_addr,
    output logic [  ROWS-1:0] o_row_hit,

    // Read data
    input  logic                        i_read,
    input  logic [ ROWS-1:0][PAD_W-1:0] i_row_rdata,
    output logic [WIDTH-1:0]            o_rdata
);

  logic [ ROWS-1:0] row_read_r;
  logic [PAD_W-1:0] rdata;

  always_comb begin
    for (int row = 0; row < ROWS; row++) begin
      o_row_hit[row] = (int'(i_addr) >> TILE_ADDR_W) == row;
    end
  end

  // Read row select, kept from the read to the next one
  always_ff @(posedge i_clk) begin
    if (i_read) begin
      row_read_r <= o_row_hit;
    end
  end

  always_comb begin
    rdata = '0;
    for (int row = 0; row < ROWS; row++) begin
      rdata |= i_row_rdata[row] & {PAD_W{row_read_r[row]}};
    end
  end

  if (PAD_W > WIDTH) begin : g_pad
    logic [PAD_W-WIDTH-1:0] unused_pad;
    assign unused_pad = rdata[PAD_W-1:WIDTH];
  end

  // read_r and the hold register are not reset, because o_rdata means
  // nothing before the first read and both are defined from then on.
  if (HOLD_RDATA) begin : g_hold
    logic             read_r;
    logic [WIDTH-1:0] hold_r;

    always_ff @(posedge i_clk) begin
      read_r <= i_read;
      if (read_r) begin
        hold_r <= rdata[WIDTH-1:0];
      end
    end

    assign o_rdata = read_r ? rdata[WIDTH-1:0] : hold_r;
  end else begin : g_no_hold
    assign o_rdata = rdata[WIDTH-1:0];
  end

`ifndef SYNTHESIS
  a_read_row :
  assert property (@(posedge i_clk) i_read && int'(i_addr) < (ROWS << TILE_ADDR_W) |-> $onehot(
      o_row_hit
  ))
  else $error("nh_ram_read: address %0d selects no single row", i_addr);
`endif

endmodule
