// One-read one-write RAM wrapper, built like nh_ram_1rw but on ASAP7
// fakeregfile macros. A read of the address written in the same cycle returns
// the old word. Users avoid that case, so nothing here checks it.
module nh_ram_1r1w
  import nh_ram_pkg::*;
#(
    parameter int DEPTH = 32,
    parameter int WIDTH = 32,
    // Clear only where the user takes o_rdata in the cycle after the read
    parameter bit HOLD_RDATA = 1'b1,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_re,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic [ WIDTH-1:0] o_rdata,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [ WIDTH-1:0] i_wdata
);

  localparam bit USE_FLOPS = DEPTH * WIDTH <= FLOP_MAX_BITS;

  if (USE_FLOPS) begin : g_flops
    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_we) begin
        mem_r[i_waddr] <= i_wdata;
      end
      if (i_re) begin
        rdata_r <= mem_r[i_raddr];
      end
    end

    assign o_rdata = rdata_r;

  end else begin : g_macros
    localparam plan_t PLAN = ram_plan(1'b1, DEPTH, WIDTH);
    localparam int TILE_DEPTH = macro_depth(PLAN.main);
    localparam int TILE_ADDR_W = $clog2(TILE_DEPTH);
    localparam int ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int COLS = PLAN.main_cols + PLAN.rest_cols;
    localparam int MAIN_W = macro_width(PLAN.main);
    localparam int REST_W = macro_width(PLAN.rest);
    localparam int PAD_W = PLAN.main_cols * MAIN_W + PLAN.rest_cols * REST_W;

    logic [      PAD_W-1:0]            wdata;
    logic [TILE_ADDR_W-1:0]            read_tile_addr;
    logic [TILE_ADDR_W-1:0]            write_tile_addr;
    logic [       ROWS-1:0]            read_row_hit;
    logic [       ROWS-1:0]            write_row_hit;
    logic [       ROWS-1:0][PAD_W-1:0] row_rdata;

    assign wdata = PAD_W'(i_wdata);
    assign read_tile_addr = TILE_ADDR_W'(i_raddr);
    assign write_tile_addr = TILE_ADDR_W'(i_waddr);

    // Write row decode
    always_comb begin
      for (int row = 0; row < ROWS; row++) begin
        write_row_hit[row] = (int'(i_waddr) >> TILE_ADDR_W) == row;
      end
    end

    // Tiles
    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar col = 0; col < COLS; col++) begin : g_col
        localparam bit IS_MAIN = col < PLAN.main_cols;
        localparam macro_e MACRO = IS_MAIN ? PLAN.main : PLAN.rest;
        localparam int TILE_W = IS_MAIN ? MAIN_W : REST_W;
        localparam int OFFSET = IS_MAIN ? col * MAIN_W
            : PLAN.main_cols * MAIN_W + (col - PLAN.main_cols) * REST_W;

        nh_ram_macro_1r1w #(
            .MACRO(MACRO)
        ) u_tile (
            .i_clk  (i_clk),
            .i_re   (i_re && read_row_hit[row]),
            .i_raddr(read_tile_addr),
            .o_rdata(row_rdata[row][OFFSET+:TILE_W]),
            .i_we   (i_we && write_row_hit[row]),
            .i_waddr(write_tile_addr),
            .i_wdata(wdata[OFFSET+:TILE_W])
        );
      end
    end

    // Read row decode and read data
    nh_ram_read #(
        .ROWS       (ROWS),
        .TILE_ADDR_W(TILE_ADDR_W),
        .ADDR_W     (ADDR_W),
        .PAD_W      (PAD_W),
        .WIDTH      (WIDTH),
        .HOLD_RDATA (HOLD_RDATA)
    ) u_read (
        .i_clk      (i_clk),
        .i_addr     (i_raddr),
        .o_row_hit  (read_row_hit),
        .i_read     (i_re),
        .i_row_rdata(row_rdata),
        .o_rdata    (o_rdata)
    );
  end

`ifndef SYNTHESIS
  a_read_addr_range :
  assert property (@(posedge i_clk) i_re |-> int'(i_raddr) < DEPTH)
  else $error("nh_ram_1r1w: read address %0d beyond depth %0d", i_raddr, DEPTH);

  a_write_addr_range :
  assert property (@(posedge i_clk) i_we |-> int'(i_waddr) < DEPTH)
  else $error("nh_ram_1r1w: write address %0d beyond depth %0d", i_waddr, DEPTH);

  a_known_control :
  assert property (@(posedge i_clk) !$isunknown(
      {i_re, i_we}
  ) && (!i_re || !$isunknown(
      i_raddr
  )) && (!i_we || !$isunknown(
      i_waddr
  )))
  else $error("nh_ram_1r1w: unknown enable or address");
`endif

endmodule
