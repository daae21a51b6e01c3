// Second pass over a checked job's offsets. We walk the offsets one per cycle,
// turn each neighbouring pair into a bag (start position and length), find
// the beats that hold the bag's indices and weights, and hand the bags on in
// order, followed by the job's end. The checks of the first pass are made
// again, so offsets rewritten between the passes end the job instead of
// making a bag longer than 65,535.
module nh_csr_open
  import nh_pkg::*;
  import nh_csr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Checked jobs, in dispatch order
    input  job_ctx_t [NUM_JOB_SLOTS-1:0] i_job_ctx,
    input  logic     [NUM_JOB_SLOTS-1:0] i_ending,
    input  logic                         i_job_valid,
    output logic                         o_job_ready,
    input  logic     [   JOB_SLOT_W-1:0] i_job,

    // Offsets
    output logic                       o_stream_start,
    output logic      [JOB_SLOT_W-1:0] o_stream_job,
    input  logic                       i_stream_busy,
    input  logic                       i_beat_valid,
    output logic                       o_beat_ready,
    input  off_beat_t                  i_beat,

    // Offsets changed under the job, or an uncorrectable buffer word
    output end_req_t o_end,

    // Bags and job ends
    output logic       o_item_valid,
    input  logic       i_item_ready,
    output open_item_t o_item
);

  localparam int END_W = BEAT_BYTES_W + BAG_LEN_W + 4;

  typedef enum logic [1:0] {
    OPEN_IDLE,
    OPEN_RUN,
    OPEN_DRAIN,
    OPEN_EOJ
  } open_state_e;

  open_state_e                  state_r;
  open_state_e                  state_nxt;
  logic        [JOB_SLOT_W-1:0] job_r;
  job_ctx_t                     ctx;
  logic                         ending;
  logic                         accept_job;
  logic                         empty_job;

  // Offset walk
  logic        [ OFF_POS_W-1:0] elem_r;
  logic        [     BAG_W-1:0] bag_r;
  logic        [          31:0] prev_r;
  logic        [    LANE_W-1:0] lane_r;
  logic                         lane_started_r;
  logic        [    LANE_W-1:0] lane;
  logic        [          63:0] value;
  logic        [          31:0] gap;
  logic                         walk;
  logic                         walk_last;
  logic                         bad_range;
  logic                         bad_order;
  logic                         bad_long;
  logic                         walk_fail;

  // Bag stage
  logic                         bag_valid_r;
  logic        [     BAG_W-1:0] bag_num_r;
  logic        [     POS_W-1:0] bag_start_r;
  logic        [ BAG_LEN_W-1:0] bag_len_r;
  logic                         bag_move;

  // Address stage
  logic        [    ADDR_W-1:0] idx_byte;
  logic        [    ADDR_W-1:0] wgt_byte;
  logic        [           1:0] idx_size;
  logic        [     END_W-1:0] idx_end;
  logic        [     END_W-1:0] wgt_end;
  open_item_t                   bag_item;
  logic                         out_valid_r;
  open_item_t                   out_r;
  logic                         out_free;

  assign ctx = i_job_ctx[job_r];
  assign ending = i_ending[job_r];
  assign empty_job = i_ending[i_job] || i_job_ctx[i_job].num_bags == '0;

  // A job starts once the last job's stream has drained
  assign o_job_ready = state_r == OPEN_IDLE && !i_stream_busy;
  assign accept_job = i_job_valid && o_job_ready;
  assign o_stream_start = accept_job && !empty_job;
  assign o_stream_job = i_job;

  // Walk one offset a cycle
  assign out_free = !out_valid_r || i_item_ready;
  assign bag_move = bag_valid_r && out_free && !ending;
  assign lane = lane_started_r ? lane_r : i_beat.lane_lo;
  assign walk = state_r == OPEN_RUN && !ending && i_beat_valid && (!bag_valid_r || bag_move);
  assign walk_last = elem_r == OFF_POS_W'(ctx.num_bags);

  always_comb begin
    if (ctx.idx64) begin
      value = i_beat.data[lane[1:0]*64+:64];
    end else begin
      value = {{32{i_beat.data[lane*32+31]}}, i_beat.data[lane*32+:32]};
    end
  end

  assign gap = value[31:0] - prev_r;
  assign bad_range = value[63:32] != '0;
  assign bad_order = elem_r != '0 && value[31:0] < prev_r;
  assign bad_long = elem_r != '0 && gap > BAG_LEN_MAX;
  assign walk_fail = walk && (i_beat.uncorrectable || bad_range || bad_order || bad_long);

  always_comb begin
    o_end = '0;
    o_end.valid = walk_fail;
    o_end.job = job_r;
    o_end.pos = POS_W'(elem_r);
    if (i_beat.uncorrectable) begin
      o_end.reason = ERR_CSR_ECC;
    end else if (bad_range) begin
      o_end.reason = ERR_OFFSET_RANGE;
    end else if (bad_order) begin
      o_end.reason = ERR_OFFSET_ORDER;
    end else begin
      o_end.reason = ERR_BAG_TOO_LONG;
    end
  end

  // Beats are dropped once the job ends
  assign o_beat_ready = (walk && !walk_fail && (lane == i_beat.lane_hi))
      || ((state_r == OPEN_RUN || state_r == OPEN_DRAIN) && ending);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      elem_r <= '0;
      bag_r <= '0;
      prev_r <= '0;
      lane_r <= '0;
      lane_started_r <= 1'b0;
      bag_valid_r <= 1'b0;
      bag_num_r <= '0;
      bag_start_r <= '0;
      bag_len_r <= '0;
    end else begin
      if (accept_job) begin
        elem_r <= '0;
        bag_r <= '0;
        lane_started_r <= 1'b0;
      end else if (walk && !walk_fail) begin
        elem_r <= elem_r + 1'b1;
        prev_r <= value[31:0];
        lane_started_r <= lane != i_beat.lane_hi;
        lane_r <= lane + 1'b1;
        if (elem_r != '0) begin
          bag_r <= bag_r + 1'b1;
        end
      end

      // A bag per offset after the first
      if (walk && !walk_fail && elem_r != '0) begin
        bag_valid_r <= 1'b1;
        bag_num_r   <= bag_r;
        bag_start_r <= prev_r;
        bag_len_r   <= gap[BAG_LEN_W-1:0];
      end else if (bag_move || ending) begin
        bag_valid_r <= 1'b0;
      end
    end
  end

  // Beats of the bag's indices or codes and of its weights
  assign idx_size = index_size_log(ctx.idx64, ctx.delta, ctx.code_w);
  assign idx_byte = ctx.indices_addr + (ADDR_W'(bag_start_r) << idx_size);
  assign wgt_byte = ctx.weights_addr + (ADDR_W'(bag_start_r) << 2);
  assign idx_end  = END_W'(idx_byte[BEAT_BYTES_W-1:0]) + (END_W'(bag_len_r) << idx_size) - 1'b1;
  assign wgt_end  = END_W'(wgt_byte[BEAT_BYTES_W-1:0]) + (END_W'(bag_len_r) << 2) - 1'b1;

  always_comb begin
    bag_item = '0;
    bag_item.bag.job = job_r;
    bag_item.bag.bag = bag_num_r;
    bag_item.bag.len = bag_len_r;
    bag_item.bag.pos = bag_start_r;
    bag_item.bag.idx64 = ctx.idx64;
    bag_item.bag.delta = ctx.delta;
    bag_item.bag.code_w = ctx.delta ? ctx.code_w : CODE_8;
    bag_item.bag.wsum = ctx.pool == POOL_WSUM;
    bag_item.bag.update = ctx.update;
    bag_item.bag.idx_addr = idx_byte[ADDR_W-1:BEAT_BYTES_W];
    bag_item.bag.idx_lane = IDX_LANE_W'(idx_byte[BEAT_BYTES_W-1:0] >> idx_size);
    bag_item.bag.wgt_addr = wgt_byte[ADDR_W-1:BEAT_BYTES_W];
    bag_item.bag.wgt_lane = wgt_byte[BEAT_BYTES_W-1:2];
    if (bag_len_r != '0) begin
      bag_item.bag.idx_beats = BEATS_W'(idx_end >> BEAT_BYTES_W) + 1'b1;
      if (ctx.pool == POOL_WSUM) begin
        bag_item.bag.wgt_beats = BEATS_W'(wgt_end >> BEAT_BYTES_W) + 1'b1;
      end
    end
  end

  // Output register, for bags and the job's end
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
      out_r <= '0;
    end else begin
      if (bag_move) begin
        out_valid_r <= 1'b1;
        out_r <= bag_item;
      end else if (state_r == OPEN_EOJ && out_free) begin
        out_valid_r <= 1'b1;
        out_r <= '0;
        out_r.eoj <= 1'b1;
        out_r.bag.job <= job_r;
      end else if (i_item_ready) begin
        out_valid_r <= 1'b0;
      end
    end
  end

  logic unused_bits;
  assign unused_bits = ^{ctx, i_beat.pos, i_beat.last, i_beat.corrected};

  assign o_item_valid = out_valid_r;
  assign o_item = out_r;

  // Job sequence
  always_comb begin
    state_nxt = state_r;
    unique case (state_r)
      OPEN_IDLE: begin
        if (accept_job) begin
          state_nxt = empty_job ? OPEN_EOJ : OPEN_RUN;
        end
      end
      OPEN_RUN: begin
        if (ending || walk_fail) begin
          state_nxt = OPEN_DRAIN;
        end else if (walk && walk_last) begin
          state_nxt = OPEN_DRAIN;
        end
      end
      OPEN_DRAIN: begin
        if (!i_stream_busy && !bag_valid_r) begin
          state_nxt = OPEN_EOJ;
        end
      end
      OPEN_EOJ: begin
        if (out_free) begin
          state_nxt = OPEN_IDLE;
        end
      end
      default: state_nxt = open_state_e'('x);
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= OPEN_IDLE;
      job_r   <= '0;
    end else begin
      state_r <= state_nxt;
      if (accept_job) begin
        job_r <= i_job;
      end
    end
  end

`ifndef SYNTHESIS
  a_item_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_item_valid && !i_item_ready |=> o_item_valid && $stable(
      o_item
  ))
  else $error("nh_csr_open: item changed before it was taken");

  a_job_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_job_valid && !o_job_ready |=> i_job_valid && $stable(
      i_job
  ))
  else $error("nh_csr_open: checked job changed before it was taken");

  a_beat_in_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_beat_valid |-> state_r == OPEN_RUN || state_r == OPEN_DRAIN)
  else $error("nh_csr_open: offsets beat outside a job");

  a_bags_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_item_valid && !o_item.eoj |-> o_item.bag.bag < i_job_ctx[o_item.bag.job].num_bags)
  else $error("nh_csr_open: bag number beyond the job");

  a_update_no_delta :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_item_valid && !o_item.eoj && o_item.bag.update |-> !o_item.bag.delta && !o_item.bag.row_bag)
  else $error("nh_csr_open: update entry opened as a delta or row bag");
`endif

endmodule
