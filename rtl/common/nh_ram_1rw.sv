// Single-port RAM wrapper. Arrays up to FLOP_MAX_BITS are a flop array, and
// larger ones are tiled onto ASAP7 fakeram macros by nh_ram_pkg::ram_plan, in
// rows by depth and columns by width. The macros define their output only in
// the cycle after a read, so with HOLD_RDATA we keep the last read word in flops.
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
    logic [       ROWS-1:0]            row_read_r;
    logic [       ROWS-1:0][PAD_W-1:0] row_rdata;
    logic [      PAD_W-1:0]            rdata;

    assign wdata = PAD_W'(i_wdata);
    assign tile_addr = TILE_ADDR_W'(i_addr);

    // Row decode
    always_comb begin
      for (int row = 0; row < ROWS; row++) begin
        row_hit[row] = (int'(i_addr) >> TILE_ADDR_W) == row;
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

    // Read row select, kept from the read to the next one
    always_ff @(posedge i_clk) begin
      if (read) begin
        row_read_r <= row_hit;
      end
    end

    always_comb begin
      rdata = '0;
      for (int row = 0; row < ROWS; row++) begin
        rdata |= row_rdata[row] & {PAD_W{row_read_r[row]}};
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
        read_r <= read;
        if (read_r) begin
          hold_r <= rdata[WIDTH-1:0];
        end
      end

      assign o_rdata = read_r ? rdata[WIDTH-1:0] : hold_r;
    end else begin : g_no_hold
      assign o_rdata = rdata[WIDTH-1:0];
    end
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
