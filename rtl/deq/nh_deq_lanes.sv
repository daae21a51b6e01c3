// Turns 128 bytes of row data into 32 FP32 lanes. The beat arrives with the row
// bytes in its data field from its first element on, except that INT4 nibbles
// come spread to one byte each. FP32, FP16, BF16 and FP8 are converted at once
// and wait beside the dequantizer, whose latency sets the depth, so every
// format leaves in order. Everything holds while i_hold is set.
module nh_deq_lanes
  import nh_pkg::*;
  import nh_deq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_hold,

    input logic       i_valid,
    input lane_beat_t i_beat,
    input row_fmt_e   i_fmt,
    input quant_t     i_quant,

    output logic       o_valid,
    output lane_beat_t o_beat
);

  localparam int DEQUANT_LATENCY = 4;
  localparam int HALF_W = 16;
  localparam int BYTE_W = 8;
  localparam logic [FP_W-1:0] CANONICAL_NAN = 32'h7FC0_0000;

  logic                       quantized;
  logic [LANES-1:0][FP_W-1:0] exact;
  logic [LANES-1:0][FP_W-1:0] dequant;
  logic [LANES-1:0]           dequant_valid;

  assign quantized = is_quantized(i_fmt);

  // Elements and conversions
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic [  FP_W-1:0] word;
    logic [HALF_W-1:0] half;
    logic [BYTE_W-1:0] byte_value;
    logic [  FP_W-1:0] fp16_value;
    logic [  FP_W-1:0] bf16_value;
    logic [  FP_W-1:0] fp8_value;

    assign word = i_beat.data[lane];
    assign half = i_beat.data[lane>>1][(lane&1)*HALF_W+:HALF_W];
    assign byte_value = i_beat.data[lane>>2][(lane&3)*BYTE_W+:BYTE_W];

    nh_fp16_to_fp32 u_fp16 (
        .i_value(half),
        .o_value(fp16_value)
    );

    nh_bf16_to_fp32 u_bf16 (
        .i_value(half),
        .o_value(bf16_value)
    );

    nh_fp8_to_fp32 u_fp8 (
        .i_value(byte_value),
        .i_e5m2 (i_fmt == FMT_FP8_E5M2),
        .o_value(fp8_value)
    );

    always_comb begin
      unique case (i_fmt)
        FMT_FP32: exact[lane] = (word[30:23] == '1 && word[22:0] != '0) ? CANONICAL_NAN : word;
        FMT_FP16: exact[lane] = fp16_value;
        FMT_BF16: exact[lane] = bf16_value;
        FMT_FP8_E4M3, FMT_FP8_E5M2: exact[lane] = fp8_value;
        default: exact[lane] = '0;
      endcase
    end

    nh_fp32_dequant #(
        .LATENCY(DEQUANT_LATENCY)
    ) u_dequant (
        .i_clk,
        .i_rst_n,
        .i_hold,
        .i_valid (i_valid && quantized),
        .i_scale (i_quant.scale),
        .i_q     (byte_value),
        .i_bias  (i_quant.bias),
        .o_valid (dequant_valid[lane]),
        .o_result(dequant[lane])
    );
  end

  // Delay line beside the dequantizer
  logic       [DEQUANT_LATENCY-1:0] valid_r;
  logic       [DEQUANT_LATENCY-1:0] quantized_r;
  lane_beat_t [DEQUANT_LATENCY-1:0] beat_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else if (!i_hold) begin
      valid_r <= {valid_r[DEQUANT_LATENCY-2:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_hold) begin
      beat_r[0] <= i_beat;
      beat_r[0].data <= exact;
      quantized_r[0] <= quantized;
      for (int stage = 1; stage < DEQUANT_LATENCY; stage++) begin
        beat_r[stage] <= beat_r[stage-1];
        quantized_r[stage] <= quantized_r[stage-1];
      end
    end
  end

  // Lanes past the row's dimension leave as zero
  always_comb begin
    o_beat = beat_r[DEQUANT_LATENCY-1];
    for (int lane = 0; lane < LANES; lane++) begin
      if (!beat_r[DEQUANT_LATENCY-1].lane_valid[lane]) begin
        o_beat.data[lane] = '0;
      end else if (quantized_r[DEQUANT_LATENCY-1]) begin
        o_beat.data[lane] = dequant[lane];
      end
    end
  end

  assign o_valid = valid_r[DEQUANT_LATENCY-1];

  logic unused_lanes;
  assign unused_lanes = ^dequant_valid[LANES-1:1];

`ifndef SYNTHESIS
  a_dequant_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[DEQUANT_LATENCY-1] && quantized_r[DEQUANT_LATENCY-1] |-> dequant_valid[0])
  else $error("nh_deq_lanes: dequantizer out of step with the delay line");

  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_valid))
  else $error("nh_deq_lanes: output valid unknown");
`endif

endmodule
