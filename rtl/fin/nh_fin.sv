// Finisher: mean scaling, output conversion, poison marking and packing
//
// Every pooled chunk runs through 32 mean-scaling lanes, with R = 1 and e = 0
// where the bag is not a mean, so all formats take the same four cycles. A mean
// bag's first chunk waits at the input for its reciprocal (seven cycles), and
// the bag's later chunks reuse it. Each chunk then becomes one 512-bit beat of
// BF16 or FP16, or two of FP32, and a poisoned bag carries the format's quiet
// NaN in every element. A training row of an UPDATE is FP32 with its momentum
// m' as word D, which needs one beat more when D is a multiple of 32.
module nh_fin
  import nh_pkg::*;
  import nh_fp_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Jobs
    input job_ctx_t [NUM_JOB_SLOTS-1:0] i_job_ctx,
    input logic                         i_job_start_valid,
    input logic     [   JOB_SLOT_W-1:0] i_job_start_slot,

    // Pooled chunks
    input  logic        i_final_valid,
    output logic        o_final_ready,
    input  final_beat_t i_final,

    // Output beats
    output logic      o_out_valid,
    input  logic      i_out_ready,
    output out_beat_t o_out,

    // Job outcome
    output fin_job_t [NUM_JOB_SLOTS-1:0] o_job
);

  localparam int MEAN_LATENCY = 4;
  localparam int RECIP_W = 34;
  localparam int RECIP_SHIFT_W = 4;
  localparam logic [RECIP_W-1:0] RECIP_ONE = RECIP_W'(1) << (RECIP_W - 1);
  localparam int HALF_LANES = LANES / 2;
  localparam int FP32_BYTES = FP32_W / 8;
  localparam int FP16_BYTES = FP16_W / 8;
  localparam int LANE_W = $clog2(LANES);

  typedef struct packed {
    out_fmt_e              out_fmt;
    logic [LANES-1:0]      lane_valid;
    logic [CHUNK_W-1:0]    chunk;
    logic                  last_chunk;
    logic [JOB_SLOT_W-1:0] job_slot;
    logic [BAG_W-1:0]      bag;
    logic                  poison;
    err_reason_e           reason;
    logic [INDEX_W-1:0]    index;
    logic                  eoj;
    logic                  train;
    logic [LANE_W-1:0]     momentum_lane;
    logic                  momentum_beat;
    logic [FP_W-1:0]       momentum;
    logic                  row_bag;
  } side_t;

  // Input skid
  logic        head_valid;
  final_beat_t head;
  logic        take_head;

  nh_skid #(
      .WIDTH($bits(final_beat_t))
  ) u_final_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_final_valid),
      .o_ready(o_final_ready),
      .i_data (i_final),
      .o_valid(head_valid),
      .i_ready(take_head),
      .o_data (head)
  );

  // Reciprocal of the bag's row count, once per mean bag
  logic                     head_mean;
  logic                     recip_start;
  logic                     recip_busy_r;
  logic                     recip_ready_r;
  logic                     recip_done;
  logic [      RECIP_W-1:0] recip_value;
  logic [RECIP_SHIFT_W-1:0] recip_shift;
  logic [      RECIP_W-1:0] recip_r;
  logic [RECIP_SHIFT_W-1:0] recip_shift_r;
  logic                     hold;

  assign head_mean = head_valid && !head.eoj && (i_job_ctx[head.job_slot].pool == POOL_MEAN)
      && !i_job_ctx[head.job_slot].update
      && head.has_data && !head.poison && (head.count != '0);
  assign recip_start = head_mean && !recip_ready_r && !recip_busy_r;
  assign take_head = head_valid && !hold && (!head_mean || recip_ready_r);

  nh_recip u_recip (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_hold (1'b0),
      .i_valid(recip_start),
      .i_count(head.count),
      .o_valid(recip_done),
      .o_recip(recip_value),
      .o_shift(recip_shift)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      recip_busy_r  <= 1'b0;
      recip_ready_r <= 1'b0;
    end else begin
      if (recip_start) begin
        recip_busy_r <= 1'b1;
      end else if (recip_done) begin
        recip_busy_r <= 1'b0;
      end
      // The reciprocal serves the bag until its last chunk is taken
      if (recip_done) begin
        recip_ready_r <= 1'b1;
      end else if (take_head && head.last_chunk) begin
        recip_ready_r <= 1'b0;
      end
    end
  end

  // R = 1 and e = 0 between mean bags, so the lanes never choose
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      recip_r       <= RECIP_ONE;
      recip_shift_r <= '0;
    end else if (recip_done) begin
      recip_r       <= recip_value;
      recip_shift_r <= recip_shift;
    end else if (take_head && head.last_chunk) begin
      recip_r       <= RECIP_ONE;
      recip_shift_r <= '0;
    end
  end

  // Mean scaling, the identity where the bag is not a mean
  logic [LANES-1:0]             mean_valid;
  logic [LANES-1:0][FP32_W-1:0] mean_result;
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    nh_mean_scale u_mean (
        .i_clk   (i_clk),
        .i_rst_n (i_rst_n),
        .i_hold  (hold),
        .i_valid (take_head),
        .i_sum   (head.data[lane]),
        .i_recip (recip_r),
        .i_shift (recip_shift_r),
        .o_valid (mean_valid[lane]),
        .o_result(mean_result[lane])
    );
  end

  // Chunk details travel beside the lanes
  side_t                       side_in;
  side_t    [MEAN_LATENCY-1:0] side_r;

  logic                        head_train;
  logic     [      LANE_W-1:0] head_dim_lane;
  out_fmt_e                    head_fmt;

  assign head_train = i_job_ctx[head.job_slot].update;
  assign head_dim_lane = i_job_ctx[head.job_slot].tdesc.dim[LANE_W-1:0];
  assign head_fmt = i_job_ctx[head.job_slot].out_fmt;

  always_comb begin
    side_in.out_fmt = head_train ? OUT_FP32 : head_fmt;
    side_in.lane_valid = head.lane_valid;
    side_in.chunk = head.chunk;
    side_in.last_chunk = head.last_chunk;
    side_in.job_slot = head.job_slot;
    side_in.bag = head.bag;
    side_in.poison = head.poison;
    side_in.reason = head.reason;
    side_in.index = head.index;
    side_in.eoj = head.eoj;
    side_in.train = head_train;
    side_in.momentum_lane = head_dim_lane;
    side_in.momentum_beat = head_dim_lane == '0;
    side_in.momentum = head.momentum;
    side_in.row_bag = head.row_bag;
  end

  always_ff @(posedge i_clk) begin
    if (!hold) begin
      side_r <= {side_r[MEAN_LATENCY-2:0], side_in};
    end
  end

  // Convert each lane, then mark poison
  side_t                          side;
  logic  [ LANES-1:0][FP16_W-1:0] lane_half;
  logic  [ LANES-1:0][BF16_W-1:0] lane_brain;
  logic  [ LANES-1:0][FP32_W-1:0] lane_single;
  logic  [ LANES-1:0][FP16_W-1:0] lane_narrow;
  logic  [ LANES-1:0]             momentum_onehot;
  logic  [ LANES-1:0]             row_lanes;
  logic  [FP32_W-1:0]             momentum_single;

  assign side = side_r[MEAN_LATENCY-1];

  // m' sits just past the last element, in this chunk unless D fills it
  assign momentum_onehot = (side.train && side.last_chunk && !side.momentum_beat)
      ? (LANES'(1) << side.momentum_lane) : '0;
  assign row_lanes = side.lane_valid | momentum_onehot;
  assign momentum_single = side.poison ? FP32_QNAN : side.momentum;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_convert
    nh_fp32_to_fp16 u_half (
        .i_value(mean_result[lane]),
        .o_value(lane_half[lane])
    );

    nh_fp32_to_bf16 u_brain (
        .i_value(mean_result[lane]),
        .o_value(lane_brain[lane])
    );

    always_comb begin
      if (side.poison) begin
        lane_single[lane] = FP32_QNAN;
      end else if (momentum_onehot[lane]) begin
        lane_single[lane] = side.momentum;
      end else begin
        lane_single[lane] = mean_result[lane];
      end
      if (side.out_fmt == OUT_BF16) begin
        lane_narrow[lane] = side.poison ? BF16_QNAN : lane_brain[lane];
      end else begin
        lane_narrow[lane] = side.poison ? FP16_QNAN : lane_half[lane];
      end
    end
  end

  // Pack: FP32 fills two beats per chunk, BF16 and FP16 one
  out_beat_t first_beat;
  out_beat_t second_beat;
  out_beat_t third_beat;
  logic      needs_second;
  logic      needs_third;

  always_comb begin
    first_beat = '0;
    first_beat.job_slot = side.job_slot;
    first_beat.bag = side.bag;
    first_beat.poison = side.poison;
    first_beat.eoj = side.eoj;
    if (side.train) begin
      first_beat.row = side.index[ROW_NUM_W-1:0];
    end
    second_beat  = first_beat;
    third_beat   = first_beat;
    needs_second = 1'b0;
    needs_third  = 1'b0;

    if (!side.eoj && side.out_fmt == OUT_FP32) begin
      needs_second = row_lanes[HALF_LANES];
      needs_third = side.train && side.last_chunk && side.momentum_beat;
      first_beat.data = lane_single[HALF_LANES-1:0];
      second_beat.data = lane_single[LANES-1:HALF_LANES];
      for (int lane = 0; lane < HALF_LANES; lane++) begin
        first_beat.keep[lane*FP32_BYTES+:FP32_BYTES]  = {FP32_BYTES{row_lanes[lane]}};
        second_beat.keep[lane*FP32_BYTES+:FP32_BYTES] = {FP32_BYTES{row_lanes[HALF_LANES+lane]}};
      end
      first_beat.beat  = OUT_BEAT_W'({side.chunk, 1'b0});
      second_beat.beat = OUT_BEAT_W'({side.chunk, 1'b1});
      first_beat.last  = side.last_chunk && !needs_second && !needs_third;
      second_beat.last = side.last_chunk && !needs_third;

      // m' alone in the first word of the next chunk
      third_beat.data  = OUT_DATA_W'(momentum_single);
      third_beat.keep  = OUT_STRB_W'({FP32_BYTES{1'b1}});
      third_beat.beat  = OUT_BEAT_W'({(CHUNK_W + 1)'(side.chunk) + 1'b1, 1'b0});
      third_beat.last  = 1'b1;
    end else if (!side.eoj) begin
      first_beat.data = lane_narrow;
      for (int lane = 0; lane < LANES; lane++) begin
        first_beat.keep[lane*FP16_BYTES+:FP16_BYTES] = {FP16_BYTES{side.lane_valid[lane]}};
      end
      first_beat.beat = OUT_BEAT_W'(side.chunk);
      first_beat.last = side.last_chunk;
    end
  end

  // Three output registers; the lanes advance only when all can take a chunk
  logic      out_ready;
  logic      first_valid_r;
  out_beat_t first_r;
  logic      second_valid_r;
  out_beat_t second_r;
  logic      third_valid_r;
  out_beat_t third_r;
  logic      push;
  logic      advance;
  logic      chunk_out;

  assign push = first_valid_r && out_ready;
  assign advance = !first_valid_r || (push && !second_valid_r);
  assign hold = !advance;
  assign chunk_out = advance && mean_valid[0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_valid_r  <= 1'b0;
      second_valid_r <= 1'b0;
      third_valid_r  <= 1'b0;
    end else if (advance) begin
      first_valid_r  <= mean_valid[0];
      second_valid_r <= mean_valid[0] && needs_second;
      third_valid_r  <= mean_valid[0] && needs_third;
    end else if (push) begin
      first_valid_r  <= second_valid_r;
      second_valid_r <= third_valid_r;
      third_valid_r  <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance) begin
      first_r  <= first_beat;
      second_r <= second_beat;
      third_r  <= third_beat;
    end else if (push) begin
      first_r  <= second_r;
      second_r <= third_r;
    end
  end

  nh_skid #(
      .WIDTH($bits(out_beat_t))
  ) u_out_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(push),
      .o_ready(out_ready),
      .i_data (first_r),
      .o_valid(o_out_valid),
      .i_ready(i_out_ready),
      .o_data (o_out)
  );

  // Bag counts per job slot, final before the job's end marker leaves
  fin_job_t [NUM_JOB_SLOTS-1:0] job_r;
  fin_job_t [NUM_JOB_SLOTS-1:0] job_nxt;

  always_comb begin
    job_nxt = job_r;
    if (chunk_out && !side.eoj && side.last_chunk) begin
      job_nxt[side.job_slot].bags = job_r[side.job_slot].bags + 1'b1;
      if (side.poison) begin
        job_nxt[side.job_slot].poisoned = job_r[side.job_slot].poisoned + 1'b1;
        if (job_r[side.job_slot].poisoned == '0) begin
          job_nxt[side.job_slot].first_reason = side.reason;
          job_nxt[side.job_slot].first_bag = side.bag;
          job_nxt[side.job_slot].first_index = side.index;
          job_nxt[side.job_slot].first_row_bag = side.row_bag;
        end
      end
    end
    if (i_job_start_valid) begin
      job_nxt[i_job_start_slot] = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_r <= '0;
    end else begin
      job_r <= job_nxt;
    end
  end

  assign o_job = job_r;

`ifndef SYNTHESIS
  // Every lane moves in step with lane 0
  a_lanes_in_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (mean_valid == '0) || (mean_valid == '1));

  a_second_needs_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) second_valid_r |-> first_valid_r);

  a_third_needs_second :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) third_valid_r |-> second_valid_r);

  // A training row's last chunk holds exactly the elements left after the full chunks
  a_train_last_lanes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (mean_valid[0] && !side.eoj && side.train && side.last_chunk)
      |-> side.lane_valid == (side.momentum_beat ? '1 : (LANES'(1) << side.momentum_lane) - 1'b1));

  a_train_middle_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (mean_valid[0] && !side.eoj && side.train && !side.last_chunk) |-> side.lane_valid == '1);

  a_recip_one_at_a_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) recip_start |-> !recip_busy_r);

  a_mean_take_has_recip :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (take_head && head_mean) |-> recip_ready_r);

  // Any other chunk is scaled by exactly one
  a_other_take_unscaled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (take_head && !head_mean) |-> (recip_r == RECIP_ONE) && (recip_shift_r == '0));

  a_final_handshake :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_final_valid && !o_final_ready) |=> i_final_valid && $stable(
      i_final
  ));

  a_out_handshake :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_out_valid && !i_out_ready) |=> o_out_valid && $stable(
      o_out
  ));

  // No job starts while its slot still has chunks on their way
  a_start_idle_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_job_start_valid && chunk_out && !side.eoj) |-> (side.job_slot != i_job_start_slot));
`endif

endmodule
