// Sum of squares S of one entry's gradient row, 51 stages
//
// Every gradient beat is squared lane by lane and summed by a 32-leaf tree.
// The beat sums of an entry are collected in chunk order, and when the last
// one arrives a 16-leaf tree over the beats finishes the 512-leaf tree. Lanes
// past D and beats past the last chunk enter as +0, which leaves every sum of
// squares unchanged, so S is bit for bit the one tree over leaves 0 to 511.
module nh_upd_sum
  import nh_fp_pkg::*;
#(
    parameter  int LANES   = 32,
    parameter  int CHUNKS  = 16,
    parameter  int TAG_W   = 4,
    localparam int CHUNK_W = $clog2(CHUNKS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // One gradient beat, lanes past D already +0
    input logic                           i_valid,
    input logic [  LANES-1:0][FP32_W-1:0] i_data,
    input logic [CHUNK_W-1:0]             i_chunk,
    input logic                           i_last,
    input logic [  TAG_W-1:0]             i_tag,

    output logic              o_valid,
    output logic [ TAG_W-1:0] o_tag,
    output logic [FP32_W-1:0] o_sum
);

  localparam int FMA_LATENCY = 5;
  localparam int LANE_LEVELS = $clog2(LANES);
  localparam int BEAT_LEVELS = $clog2(CHUNKS);
  localparam int LANE_LATENCY = FMA_LATENCY * (LANE_LEVELS + 1);
  localparam int BEAT_LATENCY = FMA_LATENCY * BEAT_LEVELS;
  localparam logic [FP32_W-1:0] FP32_ONE = 32'h3F80_0000;
  localparam logic [FP32_W-1:0] FP32_ZERO = '0;

  typedef struct packed {
    logic               valid;
    logic [CHUNK_W-1:0] chunk;
    logic               last;
    logic [TAG_W-1:0]   tag;
  } beat_info_t;

  typedef struct packed {
    logic             valid;
    logic [TAG_W-1:0] tag;
  } entry_info_t;

  // Squares
  logic [FP32_W-1:0] lane_level[LANE_LEVELS+1][LANES];

  for (genvar lane = 0; lane < LANES; lane++) begin : g_square
    nh_fp32_fma u_square (
        .i_clk   (i_clk),
        .i_rst_n (i_rst_n),
        .i_hold  (1'b0),
        .i_valid (i_valid),
        .i_max   (1'b0),
        .i_a     (i_data[lane]),
        .i_b     (i_data[lane]),
        .i_c     (FP32_ZERO),
        .o_valid (),
        .o_result(lane_level[0][lane])
    );
  end

  // Tree over the lanes of a beat, node i of a level adding nodes 2i and 2i + 1
  for (genvar level = 1; level <= LANE_LEVELS; level++) begin : g_lane_level
    for (genvar node = 0; node < (LANES >> level); node++) begin : g_node
      nh_fp32_fma u_add (
          .i_clk   (i_clk),
          .i_rst_n (i_rst_n),
          .i_hold  (1'b0),
          .i_valid (1'b1),
          .i_max   (1'b0),
          .i_a     (lane_level[level-1][2*node]),
          .i_b     (FP32_ONE),
          .i_c     (lane_level[level-1][2*node+1]),
          .o_valid (),
          .o_result(lane_level[level][node])
      );
    end
    for (genvar node = LANES >> level; node < LANES; node++) begin : g_unused
      assign lane_level[level][node] = '0;
    end
  end

  // Beat order and tags beside the lane tree
  beat_info_t beat_info_r[LANE_LATENCY];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = 0; stage < LANE_LATENCY; stage++) begin
        beat_info_r[stage].valid <= 1'b0;
      end
    end else begin
      beat_info_r[0].valid <= i_valid;
      for (int stage = 1; stage < LANE_LATENCY; stage++) begin
        beat_info_r[stage].valid <= beat_info_r[stage-1].valid;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    beat_info_r[0].chunk <= i_chunk;
    beat_info_r[0].last  <= i_last;
    beat_info_r[0].tag   <= i_tag;
    for (int stage = 1; stage < LANE_LATENCY; stage++) begin
      beat_info_r[stage].chunk <= beat_info_r[stage-1].chunk;
      beat_info_r[stage].last  <= beat_info_r[stage-1].last;
      beat_info_r[stage].tag   <= beat_info_r[stage-1].tag;
    end
  end

  // Beat sums of the open entry. Chunk 0 clears the later registers, so the
  // tree can start from flops in the cycle after the last beat.
  beat_info_t              beat_out;
  logic       [FP32_W-1:0] beat_sum;
  logic       [FP32_W-1:0] beat_sum_r      [       CHUNKS];
  logic       [FP32_W-1:0] beat_level      [BEAT_LEVELS+1] [CHUNKS];
  logic                    beat_tree_go_r;
  logic       [ TAG_W-1:0] beat_tree_tag_r;

  assign beat_out = beat_info_r[LANE_LATENCY-1];
  assign beat_sum = lane_level[LANE_LEVELS][0];

  always_ff @(posedge i_clk) begin
    if (beat_out.valid) begin
      for (int chunk = 0; chunk < CHUNKS; chunk++) begin
        if (CHUNK_W'(chunk) == beat_out.chunk) begin
          beat_sum_r[chunk] <= beat_sum;
        end else if (beat_out.chunk == '0) begin
          beat_sum_r[chunk] <= FP32_ZERO;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_tree_go_r <= 1'b0;
    end else begin
      beat_tree_go_r <= beat_out.valid && beat_out.last;
    end
  end

  always_ff @(posedge i_clk) begin
    beat_tree_tag_r <= beat_out.tag;
  end

  assign beat_level[0] = beat_sum_r;

  // Tree over the beats
  for (genvar level = 1; level <= BEAT_LEVELS; level++) begin : g_beat_level
    for (genvar node = 0; node < (CHUNKS >> level); node++) begin : g_node
      nh_fp32_fma u_add (
          .i_clk   (i_clk),
          .i_rst_n (i_rst_n),
          .i_hold  (1'b0),
          .i_valid (1'b1),
          .i_max   (1'b0),
          .i_a     (beat_level[level-1][2*node]),
          .i_b     (FP32_ONE),
          .i_c     (beat_level[level-1][2*node+1]),
          .o_valid (),
          .o_result(beat_level[level][node])
      );
    end
    for (genvar node = CHUNKS >> level; node < CHUNKS; node++) begin : g_unused
      assign beat_level[level][node] = '0;
    end
  end

  entry_info_t entry_info_r[BEAT_LATENCY];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = 0; stage < BEAT_LATENCY; stage++) begin
        entry_info_r[stage].valid <= 1'b0;
      end
    end else begin
      entry_info_r[0].valid <= beat_tree_go_r;
      for (int stage = 1; stage < BEAT_LATENCY; stage++) begin
        entry_info_r[stage].valid <= entry_info_r[stage-1].valid;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    entry_info_r[0].tag <= beat_tree_tag_r;
    for (int stage = 1; stage < BEAT_LATENCY; stage++) begin
      entry_info_r[stage].tag <= entry_info_r[stage-1].tag;
    end
  end

  assign o_valid = entry_info_r[BEAT_LATENCY-1].valid;
  assign o_tag   = entry_info_r[BEAT_LATENCY-1].tag;
  assign o_sum   = beat_level[BEAT_LEVELS][0];

  // Unused tree slots
  logic unused_nodes;

  always_comb begin
    unused_nodes = 1'b0;
    for (int node = 1; node < LANES; node++) begin
      unused_nodes ^= ^lane_level[LANE_LEVELS][node];
    end
    for (int node = 1; node < CHUNKS; node++) begin
      unused_nodes ^= ^beat_level[BEAT_LEVELS][node];
    end
  end

`ifndef SYNTHESIS
  // Beats of an entry arrive in chunk order, one entry at a time
  logic [CHUNK_W-1:0] next_chunk_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_chunk_r <= '0;
    end else if (i_valid) begin
      next_chunk_r <= i_last ? '0 : i_chunk + 1'b1;
    end
  end

  a_chunk_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> i_chunk == next_chunk_r);

  a_no_negative_zero_leaf :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    beat_out.valid |-> beat_sum != 32'h8000_0000);
`endif

endmodule
