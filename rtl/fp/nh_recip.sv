// Reciprocal of a bag's row count for the mean, seven stages
//
// n = m x 2^e with m = M / 2^15 in [1, 2). A 256-entry table gives the value
// and slope at the top eight fraction bits of m, linear interpolation on the
// next seven bits gives the seed y0 (about 17 bits), and one Newton-Raphson
// step gives R = 1/m as a Q1.33 value. Every step is the specification's, to
// the bit, so the mean matches the reference model exactly.
module nh_recip #(
    parameter int LATENCY = 7
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_hold,

    input logic        i_valid,
    input logic [15:0] i_count,

    output logic        o_valid,
    output logic [33:0] o_recip,
    output logic [ 3:0] o_shift
);

  localparam int COUNT_W = 16;
  localparam int SHIFT_W = 4;
  localparam int INDEX_W = 8;
  localparam int FRAC_W = 7;
  localparam int VALUE_W = 33;
  localparam int SLOPE_W = 24;
  localparam int SLOPE_PROD_W = SLOPE_W + FRAC_W;
  localparam int SEED_W = VALUE_W;
  localparam int SEED_SPLIT = 17;
  localparam int SEED_HIGH_W = SEED_W - SEED_SPLIT;
  localparam int CHECK_W = 48;
  localparam int ERROR_W = 48;
  localparam int ERROR_PART_W = 16;
  localparam int ERROR_PARTS = ERROR_W / ERROR_PART_W;
  localparam int FULL_W = SEED_W + ERROR_W;
  localparam int RESULT_SHIFT = 46;
  localparam int RECIP_W = 34;

  // Stage 1: normalize n and read the table
  logic [$clog2(COUNT_W+1)-1:0] leading_zeros;
  logic                         unused_count_zero;
  logic [          COUNT_W-1:0] normalized;
  logic [          VALUE_W-1:0] table_value;
  logic [          SLOPE_W-1:0] table_slope;

  nh_fp_lzc #(
      .WIDTH(COUNT_W)
  ) u_lzc (
      .i_value(i_count),
      .o_count(leading_zeros),
      .o_zero (unused_count_zero)
  );

  assign normalized = i_count << leading_zeros;

  nh_recip_table u_table (
      .i_index(normalized[COUNT_W-2-:INDEX_W]),
      .o_value(table_value),
      .o_slope(table_slope)
  );

  logic [COUNT_W-1:0] s1_normalized_r;
  logic [VALUE_W-1:0] s1_value_r;
  logic [SLOPE_W-1:0] s1_slope_r;
  logic [SHIFT_W-1:0] s1_shift_r;

  always_ff @(posedge i_clk) begin
    if (!i_hold) begin
      s1_normalized_r <= normalized;
      s1_value_r <= table_value;
      s1_slope_r <= table_slope;
      s1_shift_r <= SHIFT_W'(COUNT_W - 1) - SHIFT_W'(leading_zeros);
    end
  end

  // Stage 2: slope times the next seven bits
  logic [SLOPE_PROD_W-1:0] s2_slope_product_r;
  logic [     COUNT_W-1:0] s2_normalized_r;
  logic [     VALUE_W-1:0] s2_value_r;
  logic [     SHIFT_W-1:0] s2_shift_r;

  always_ff @(posedge i_clk) begin
    if (!i_hold) begin
      s2_slope_product_r <= SLOPE_PROD_W'(s1_slope_r) * SLOPE_PROD_W'(s1_normalized_r[FRAC_W-1:0]);
      s2_normalized_r <= s1_normalized_r;
      s2_value_r <= s1_value_r;
      s2_shift_r <= s1_shift_r;
    end
  end

  // Stage 3: seed y0 = V - floor(D x t / 128)
  logic [ SEED_W-1:0] s3_seed_r;
  logic [COUNT_W-1:0] s3_normalized_r;
  logic [SHIFT_W-1:0] s3_shift_r;

  always_ff @(posedge i_clk) begin
    if (!i_hold) begin
      s3_seed_r <= s2_value_r - SEED_W'(s2_slope_product_r >> FRAC_W);
      s3_normalized_r <= s2_normalized_r;
      s3_shift_r <= s2_shift_r;
    end
  end

  // Stage 4: p = M x y0 in two partial products
  logic [COUNT_W+SEED_SPLIT-1:0] s4_check_low_r;
  logic [COUNT_W+SEED_HIGH_W-1:0] s4_check_high_r;
  logic [SEED_W-1:0] s4_seed_r;
  logic [SHIFT_W-1:0] s4_shift_r;

  always_ff @(posedge i_clk) begin
    if (!i_hold) begin
      s4_check_low_r <= s3_normalized_r * s3_seed_r[SEED_SPLIT-1:0];
      s4_check_high_r <= s3_normalized_r * s3_seed_r[SEED_W-1:SEED_SPLIT];
      s4_seed_r <= s3_seed_r;
      s4_shift_r <= s3_shift_r;
    end
  end

  // Stage 5: q = 2^48 - p, where 0 < p < 2^48
  logic [CHECK_W-1:0] product_check;
  logic [ERROR_W-1:0] s5_error_r;
  logic [ SEED_W-1:0] s5_seed_r;
  logic [SHIFT_W-1:0] s5_shift_r;

  assign product_check = CHECK_W'(s4_check_low_r) + (CHECK_W'(s4_check_high_r) << SEED_SPLIT);

  always_ff @(posedge i_clk) begin
    if (!i_hold) begin
      s5_error_r <= ERROR_W'(0) - product_check;
      s5_seed_r  <= s4_seed_r;
      s5_shift_r <= s4_shift_r;
    end
  end

  // Stage 6: y0 x q in six partial products
  localparam int PART_LOW_W = SEED_SPLIT + ERROR_PART_W;
  localparam int PART_HIGH_W = SEED_HIGH_W + ERROR_PART_W;

  logic [ PART_LOW_W-1:0] part_low_nxt  [ERROR_PARTS];
  logic [PART_HIGH_W-1:0] part_high_nxt [ERROR_PARTS];
  logic [ PART_LOW_W-1:0] s6_part_low_r [ERROR_PARTS];
  logic [PART_HIGH_W-1:0] s6_part_high_r[ERROR_PARTS];
  logic [    SHIFT_W-1:0] s6_shift_r;

  always_comb begin
    for (int part = 0; part < ERROR_PARTS; part++) begin
      part_low_nxt[part] = s5_seed_r[SEED_SPLIT-1:0] * s5_error_r[part*ERROR_PART_W+:ERROR_PART_W];
      part_high_nxt[part] = s5_seed_r[SEED_W-1:SEED_SPLIT] * s5_error_r[part*ERROR_PART_W+:ERROR_PART_W];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_hold) begin
      s6_part_low_r <= part_low_nxt;
      s6_part_high_r <= part_high_nxt;
      s6_shift_r <= s5_shift_r;
    end
  end

  // Stage 7: R = floor(y0 x q / 2^46)
  logic [ FULL_W-1:0] full_product;
  logic [RECIP_W-1:0] s7_recip_r;
  logic [SHIFT_W-1:0] s7_shift_r;

  always_comb begin
    full_product = '0;
    for (int part = 0; part < ERROR_PARTS; part++) begin
      full_product = full_product + (FULL_W'(s6_part_low_r[part]) << (part * ERROR_PART_W))
                   + (FULL_W'(s6_part_high_r[part]) << (part * ERROR_PART_W + SEED_SPLIT));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_hold) begin
      s7_recip_r <= RECIP_W'(full_product >> RESULT_SHIFT);
      s7_shift_r <= s6_shift_r;
    end
  end

  // Valid pipeline
  logic [LATENCY-1:0] valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else if (!i_hold) begin
      valid_r <= {valid_r[LATENCY-2:0], i_valid};
    end
  end

  assign o_valid = valid_r[LATENCY-1];
  assign o_recip = s7_recip_r;
  assign o_shift = s7_shift_r;

`ifndef SYNTHESIS
  initial begin
    if (LATENCY != 7) $error("nh_recip has a fixed latency of 7");
  end

  // R is 2^33 for m = 1 and in [2^32, 2^33) otherwise
  a_recip_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid |-> (o_recip[RECIP_W-1] ? (o_recip[RECIP_W-2:0] == '0) : o_recip[RECIP_W-2]));

  a_count_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_valid && !i_hold) |-> (i_count != '0));
`endif

endmodule
