// The 16 FMA lanes of the update step, w' = fma(-mult, G, w), half a beat a cycle
//
// A chunk's G and w words are loaded together, the low 16 lanes go in the
// next cycle and the high 16 in the one after, once they have been moved
// down, so the lanes only ever read flops. The two halves come back together
// as one 32-lane beat.
module nh_upd_lanes
  import nh_fp_pkg::*;
#(
    parameter int LANES  = 32,
    parameter int INFO_W = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                          i_load,
    input logic [ LANES-1:0][FP32_W-1:0] i_grad,
    input logic [ LANES-1:0][FP32_W-1:0] i_row,
    input logic [FP32_W-1:0]             i_neg_mult,
    input logic [INFO_W-1:0]             i_info,

    output logic                          o_valid,
    output logic [ LANES-1:0][FP32_W-1:0] o_result,
    output logic [INFO_W-1:0]             o_info
);

  localparam int HALF_LANES = LANES / 2;
  localparam int FMA_LATENCY = 5;

  typedef logic [HALF_LANES-1:0][FP32_W-1:0] half_lanes_t;

  logic                          low_valid_r;
  logic                          high_valid_r;
  logic [ LANES-1:0][FP32_W-1:0] grad_r;
  logic [ LANES-1:0][FP32_W-1:0] row_r;
  logic [FP32_W-1:0]             neg_mult_r;
  logic [INFO_W-1:0]             info_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      low_valid_r  <= 1'b0;
      high_valid_r <= 1'b0;
    end else begin
      low_valid_r  <= i_load;
      high_valid_r <= low_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_load) begin
      grad_r <= i_grad;
      row_r <= i_row;
      neg_mult_r <= i_neg_mult;
      info_r <= i_info;
    end else if (low_valid_r) begin
      grad_r[HALF_LANES-1:0] <= grad_r[LANES-1:HALF_LANES];
      row_r[HALF_LANES-1:0]  <= row_r[LANES-1:HALF_LANES];
    end
  end

  half_lanes_t lane_result;

  for (genvar lane = 0; lane < HALF_LANES; lane++) begin : g_lane
    nh_fp32_fma u_fma (
        .i_clk   (i_clk),
        .i_rst_n (i_rst_n),
        .i_hold  (1'b0),
        .i_valid (low_valid_r || high_valid_r),
        .i_max   (1'b0),
        .i_a     (neg_mult_r),
        .i_b     (grad_r[lane]),
        .i_c     (row_r[lane]),
        .o_valid (),
        .o_result(lane_result[lane])
    );
  end

  // Which half and whose chunk beside the lanes
  logic        [FMA_LATENCY-1:0] low_out_r;
  logic        [FMA_LATENCY-1:0] high_out_r;
  logic        [     INFO_W-1:0] info_out_r   [FMA_LATENCY];
  half_lanes_t                   low_result_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      low_out_r  <= '0;
      high_out_r <= '0;
    end else begin
      low_out_r  <= {low_out_r[FMA_LATENCY-2:0], low_valid_r};
      high_out_r <= {high_out_r[FMA_LATENCY-2:0], high_valid_r};
    end
  end

  always_ff @(posedge i_clk) begin
    info_out_r[0] <= info_r;
    for (int stage = 1; stage < FMA_LATENCY; stage++) begin
      info_out_r[stage] <= info_out_r[stage-1];
    end
    if (low_out_r[FMA_LATENCY-1]) begin
      low_result_r <= lane_result;
    end
  end

  assign o_valid  = high_out_r[FMA_LATENCY-1];
  assign o_result = {lane_result, low_result_r};
  assign o_info   = info_out_r[FMA_LATENCY-1];

`ifndef SYNTHESIS
  // A load waits for the high half of the one before
  a_load_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load |-> !low_valid_r);

  a_halves_paired :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) high_out_r[FMA_LATENCY-1] |-> $past(
      low_out_r[FMA_LATENCY-1]
  ));
`endif

endmodule
