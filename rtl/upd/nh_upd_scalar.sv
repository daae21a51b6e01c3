// Scalar chain of the update step, 51 stages, one entry a cycle at most
//
// g = mean(S) with n = D goes through the mean's own reciprocal and scaling,
// then m' = m + g, d = sqrt(m'), e = d + EPS and mult = LR / e. Only the tag
// and job slot travel with an entry. The momentum, EPS and LR are asked for
// by tag or slot in the stage that uses them, and m' is handed back in the
// stage that forms it, so the caller keeps one copy of each per entry.
module nh_upd_scalar
  import nh_fp_pkg::*;
#(
    parameter  int TAG_W   = 4,
    parameter  int SLOT_W  = 2,
    parameter  int DIM_W   = 10,
    localparam int LATENCY = 51
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic              i_valid,
    input logic [ TAG_W-1:0] i_tag,
    input logic [SLOT_W-1:0] i_slot,
    input logic [FP32_W-1:0] i_sum,
    input logic [ DIM_W-1:0] i_dim,

    // Momentum of the entry entering m + g
    output logic [ TAG_W-1:0] o_momentum_tag,
    input  logic [FP32_W-1:0] i_momentum,

    // m' as it is formed
    output logic              o_new_momentum_valid,
    output logic [ TAG_W-1:0] o_new_momentum_tag,
    output logic [FP32_W-1:0] o_new_momentum,

    // EPS and LR of the job, looked up by slot
    output logic [SLOT_W-1:0] o_eps_slot,
    input  logic [FP32_W-1:0] i_eps,
    output logic [SLOT_W-1:0] o_lr_slot,
    input  logic [FP32_W-1:0] i_lr,

    output logic              o_valid,
    output logic [ TAG_W-1:0] o_tag,
    output logic [FP32_W-1:0] o_mult
);

  localparam int RECIP_LATENCY = 7;
  localparam int MEAN_LATENCY = 4;
  localparam int ADD_LATENCY = 5;
  localparam int SQRT_LATENCY = 14;
  localparam int MEAN_STAGE = RECIP_LATENCY;
  localparam int MOMENTUM_STAGE = MEAN_STAGE + MEAN_LATENCY;
  localparam int SQRT_STAGE = MOMENTUM_STAGE + ADD_LATENCY;
  localparam int EPS_STAGE = SQRT_STAGE + SQRT_LATENCY;
  localparam int DIV_STAGE = EPS_STAGE + ADD_LATENCY;
  localparam int DIV_LATENCY = LATENCY - DIV_STAGE;
  localparam logic [FP32_W-1:0] FP32_ONE = 32'h3F80_0000;
  localparam int COUNT_W = 16;

  typedef struct packed {
    logic              valid;
    logic [TAG_W-1:0]  tag;
    logic [SLOT_W-1:0] slot;
  } entry_info_t;

  // Tag and slot beside the arithmetic; stage k holds the entry issued k cycles ago
  entry_info_t info_r[LATENCY+1];

  assign info_r[0] = '{valid: i_valid, tag: i_tag, slot: i_slot};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = 1; stage <= LATENCY; stage++) begin
        info_r[stage].valid <= 1'b0;
      end
    end else begin
      for (int stage = 1; stage <= LATENCY; stage++) begin
        info_r[stage].valid <= info_r[stage-1].valid;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int stage = 1; stage <= LATENCY; stage++) begin
      info_r[stage].tag  <= info_r[stage-1].tag;
      info_r[stage].slot <= info_r[stage-1].slot;
    end
  end

  // Reciprocal of n = D, with S waiting beside it
  logic [      33:0] recip;
  logic [       3:0] recip_shift;
  logic              recip_valid;
  logic [FP32_W-1:0] sum_r       [RECIP_LATENCY];

  nh_recip u_recip (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_hold (1'b0),
      .i_valid(i_valid),
      .i_count(COUNT_W'(i_dim)),
      .o_valid(recip_valid),
      .o_recip(recip),
      .o_shift(recip_shift)
  );

  always_ff @(posedge i_clk) begin
    sum_r[0] <= i_sum;
    for (int stage = 1; stage < RECIP_LATENCY; stage++) begin
      sum_r[stage] <= sum_r[stage-1];
    end
  end

  // g = mean(S)
  logic              mean_valid;
  logic [FP32_W-1:0] mean;

  nh_mean_scale u_mean (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_hold  (1'b0),
      .i_valid (info_r[MEAN_STAGE].valid),
      .i_sum   (sum_r[RECIP_LATENCY-1]),
      .i_recip (recip),
      .i_shift (recip_shift),
      .o_valid (mean_valid),
      .o_result(mean)
  );

  // m' = m + g
  logic              momentum_valid;
  logic [FP32_W-1:0] new_momentum;

  // Table lookups are registered before they meet the adders and the divider
  logic [FP32_W-1:0] momentum_r;
  logic [FP32_W-1:0] eps_r;
  logic [FP32_W-1:0] lr_r;

  assign o_momentum_tag = info_r[MOMENTUM_STAGE-1].tag;
  assign o_eps_slot = info_r[EPS_STAGE-1].slot;
  assign o_lr_slot = info_r[DIV_STAGE-1].slot;

  always_ff @(posedge i_clk) begin
    momentum_r <= i_momentum;
    eps_r <= i_eps;
    lr_r <= i_lr;
  end

  nh_fp32_fma u_momentum_add (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_hold  (1'b0),
      .i_valid (info_r[MOMENTUM_STAGE].valid),
      .i_max   (1'b0),
      .i_a     (mean),
      .i_b     (FP32_ONE),
      .i_c     (momentum_r),
      .o_valid (momentum_valid),
      .o_result(new_momentum)
  );

  assign o_new_momentum_valid = info_r[SQRT_STAGE].valid;
  assign o_new_momentum_tag = info_r[SQRT_STAGE].tag;
  assign o_new_momentum = new_momentum;

  // d = sqrt(m')
  logic              sqrt_valid;
  logic [FP32_W-1:0] root;

  nh_upd_sqrt u_sqrt (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (info_r[SQRT_STAGE].valid),
      .i_operand(new_momentum),
      .o_valid  (sqrt_valid),
      .o_result (root)
  );

  // e = d + EPS
  logic              eps_valid;
  logic [FP32_W-1:0] denominator;

  nh_fp32_fma u_eps_add (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_hold  (1'b0),
      .i_valid (info_r[EPS_STAGE].valid),
      .i_max   (1'b0),
      .i_a     (root),
      .i_b     (FP32_ONE),
      .i_c     (eps_r),
      .o_valid (eps_valid),
      .o_result(denominator)
  );

  // mult = LR / e
  logic div_valid;

  nh_upd_div #(
      .LATENCY(DIV_LATENCY)
  ) u_div (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (info_r[DIV_STAGE].valid),
      .i_a     (lr_r),
      .i_b     (denominator),
      .o_valid (div_valid),
      .o_result(o_mult)
  );

  assign o_valid = info_r[LATENCY].valid;
  assign o_tag   = info_r[LATENCY].tag;

  logic unused_last_slot;
  assign unused_last_slot = ^info_r[LATENCY].slot;

`ifndef SYNTHESIS
  // Every unit's own valid lines up with the stage that reads its result
  a_recip_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) recip_valid == info_r[MEAN_STAGE].valid);

  a_mean_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    mean_valid == info_r[MOMENTUM_STAGE].valid);

  a_momentum_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    momentum_valid == info_r[SQRT_STAGE].valid);

  a_sqrt_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sqrt_valid == info_r[EPS_STAGE].valid);

  a_eps_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) eps_valid == info_r[DIV_STAGE].valid);

  a_div_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) div_valid == o_valid);

  a_dim_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> i_dim != '0);
`endif

endmodule
