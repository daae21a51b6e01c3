// Single-port RAM wrapper. Arrays up to FLOP_MAX_BITS are a flop array, and
// larger ones are tiled onto ASAP7 fakeram macros by nh_ram_pkg::ram_plan, in
// rows by depth and columns by width. nh_ram_read selects the row on a read,
// and with HOLD_RDATA keeps the last read word in flops.
module nh_ram_1rw
  import nh_ram_pkg::*;
#(
    parameter int DEPTH = 64,
    parameter int WIDTH = 32,
    // Clear only where the user takes o_rdata in the cycle after the read
    parameter bit HOLD_RDATA = 1'b1,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

  localparam bit USE_FLOPS = DEPTH * WIDTH <= FLOP_MAX_BITS;

  logic read;

  assign read = i_en && !i_we;

  if (USE_FLOPS) begin : g_flops
    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_en && i_we) begin
        mem_r[i_addr] <= i_wdata;
      end
      if (read) begin
        rdata_r <= mem_r[i_addr];
      end
    end

    assign o_rdata = rdata_r;

  end else begin : g_macros
    localparam plan_t PLAN = ram_plan(1'b0, DEPTH, WIDTH);
    localparam int TILE_DEPTH = macro_depth(PLAN.main);
    localparam int TILE_ADDR_W = $clog2(TILE_DEPTH);
    localparam int ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int COLS = PLAN.main_cols + PLAN.rest_cols;
    localparam int MAIN_W = macro_width(PLAN.main);
    localparam int REST_W = macro_width(PLAN.rest);
    localparam int PAD_W = PLAN.main_cols * MAIN_W + PLAN.rest_cols * REST_W;

    logic [      PAD_W-1:0]            wdata;
    logic [TILE_ADDR_W-1:0]            tile_addr;
    logic [       ROWS-1:0]            row_hit;
    logic [       ROWS-1:0][PAD_W-1:0] row_rdata;

    assign wdata = PAD_W'(i_wdata);
    assign tile_addr = TILE_ADDR_W'(i_addr);

    // Tiles
    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar col = 0; col < COLS; col++) begin : g_col
        localparam bit IS_MAIN = col < PLAN.main_cols;
        localparam macro_e MACRO = IS_MAIN ? PLAN.main : PLAN.rest;
        localparam int TILE_W = IS_MAIN ? MAIN_W : REST_W;
        localparam int OFFSET = IS_MAIN ? col * MAIN_W
            : PLAN.main_cols * MAIN_W + (col - PLAN.main_cols) * REST_W;

        nh_ram_macro_1rw #(
            .MACRO(MACRO)
        ) u_tile (
            .i_clk  (i_clk),
            .i_ce   (i_en && row_hit[row]),
            .i_we   (i_we),
            .i_addr (tile_addr),
            .i_wdata(wdata[OFFSET+:TILE_W]),
            .o_rdata(row_rdata[row][OFFSET+:TILE_W])
        );
      end
    end

    // Row decode and read data
    nh_ram_read #(
        .ROWS       (ROWS),
        .TILE_ADDR_W(TILE_ADDR_W),
        .ADDR_W     (ADDR_W),
        .PAD_W      (PAD_W),
        .WIDTH      (WIDTH),
        .HOLD_RDATA (HOLD_RDATA)
    ) u_read (
        .i_clk      (i_clk),
        .i_addr     (i_addr),
        .o_row_hit  (row_hit),
        .i_read     (read),
        .i_row_rdata(row_rdata),
        .o_rdata    (o_rdata)
    );
  end

`ifndef SYNTHESIS
  a_addr_range :
  assert property (@(posedge i_clk) i_en |-> int'(i_addr) < DEPTH)
  else $error("nh_ram_1rw: address %0d beyond depth %0d", i_addr, DEPTH);

  a_known_control :
  assert property (@(posedge i_clk) !$isunknown(i_en) && (!i_en || !$isunknown({i_we, i_addr})))
  else $error("nh_ram_1rw: unknown enable, write enable or address");
`endif

endmodule
