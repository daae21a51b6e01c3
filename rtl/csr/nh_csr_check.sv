// First pass over a job's offsets. Every beat is checked whole in one cycle,
// lane against lane and the first lane against the last offset of the beat
// before, and the first failing position in position order ends the job.
// An UPDATE's row list is checked beside the offsets (nh_csr_rows), so a
// failure of either side waits until the other has passed every lower
// position, and at the same position the offsets win. The job is handed on
// only after both were checked whole or after its streams have drained.
module nh_csr_check
  import nh_pkg::*;
  import nh_csr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Job
    input  logic                     i_start,
    input  logic [   JOB_SLOT_W-1:0] i_job,
    input  logic                     i_idx64,
    input  logic                     i_update,
    input  logic [NUM_JOB_SLOTS-1:0] i_ending,
    output logic                     o_idle,

    // Offsets
    input  logic      i_stream_busy,
    input  logic      i_beat_valid,
    output logic      o_beat_ready,
    input  off_beat_t i_beat,

    // Row list of an UPDATE
    input logic                        i_rows_all,
    input logic        [OFF_POS_W-1:0] i_rows_passed,
    input logic                        i_rows_fail,
    input err_reason_e                 i_rows_fail_reason,
    input logic        [OFF_POS_W-1:0] i_rows_fail_pos,

    // Malformed offsets or rows, or an uncorrectable buffer word
    output end_req_t o_end,

    // Checked job, in dispatch order
    output logic                  o_done_valid,
    input  logic                  i_done_ready,
    output logic [JOB_SLOT_W-1:0] o_done_job
);

  typedef enum logic [1:0] {
    CHECK_IDLE,
    CHECK_RUN,
    CHECK_DRAIN,
    CHECK_DONE
  } check_state_e;

  check_state_e                        state_r;
  check_state_e                        state_nxt;
  logic         [JOB_SLOT_W-1:0]       job_r;
  logic                                idx64_r;
  logic                                update_r;
  logic                                ending;

  // Beat under check
  logic                                take;
  logic         [          31:0]       prev_r;
  logic                                has_prev_r;
  logic                                beat_valid_r;
  off_beat_t                           beat_r;
  logic         [          31:0]       beat_prev_r;
  logic                                beat_has_prev_r;

  // Per lane
  logic         [  LANES_32-1:0][31:0] lane_low;
  logic         [  LANES_32-1:0]       lane_high_bad;
  logic         [  LANES_32-1:0]       lane_used;
  logic         [  LANES_32-1:0]       lane_range;
  logic         [  LANES_32-1:0]       lane_order;
  logic         [  LANES_32-1:0]       lane_long;
  logic         [  LANES_32-1:0]       lane_fail;
  logic                                fail_found;
  logic         [    LANE_W-1:0]       fail_lane;
  logic         [  LANES_32-1:0]       unused_fail_onehot;
  err_reason_e                         fail_reason;

  // Result
  logic                                result_valid_r;
  logic                                result_fail_r;
  err_reason_e                         result_reason_r;
  logic         [ OFF_POS_W-1:0]       result_pos_r;
  logic         [ OFF_POS_W-1:0]       result_end_r;
  logic                                result_last_r;

  // Offsets against rows
  logic                                held_r;
  err_reason_e                         held_reason_r;
  logic         [ OFF_POS_W-1:0]       held_pos_r;
  logic         [ OFF_POS_W-1:0]       passed_r;
  logic                                offsets_all_r;
  logic                                offsets_fail;
  err_reason_e                         offsets_reason;
  logic         [ OFF_POS_W-1:0]       offsets_pos;
  logic                                offsets_first;
  logic                                rows_first;
  logic                                offsets_all;
  logic                                fail_now;
  logic                                hand_off;

  assign ending = i_ending[job_r];
  assign hand_off = state_r == CHECK_DONE && i_done_ready;

  // Take every beat as it comes, and drop them once the job ends
  assign o_beat_ready = (state_r == CHECK_RUN) || (state_r == CHECK_DRAIN);
  assign take = i_beat_valid && o_beat_ready && state_r == CHECK_RUN && !ending;

  // Lane values and their neighbours
  always_comb begin
    for (int lane = 0; lane < LANES_32; lane++) begin
      if (idx64_r) begin
        if (lane < LANES_64) begin
          lane_low[lane] = beat_r.data[lane*64+:32];
          lane_high_bad[lane] = beat_r.data[lane*64+32+:32] != '0;
        end else begin
          lane_low[lane] = '0;
          lane_high_bad[lane] = 1'b0;
        end
      end else begin
        lane_low[lane] = beat_r.data[lane*32+:32];
        lane_high_bad[lane] = beat_r.data[lane*32+31];
      end
    end
  end

  always_comb begin
    logic [31:0] prev;
    logic        has_prev;
    logic [31:0] gap;
    for (int lane = 0; lane < LANES_32; lane++) begin
      lane_used[lane] = LANE_W'(lane) >= beat_r.lane_lo && LANE_W'(lane) <= beat_r.lane_hi;
      if (lane == 0 || LANE_W'(lane) == beat_r.lane_lo) begin
        prev = beat_prev_r;
        has_prev = beat_has_prev_r;
      end else begin
        prev = lane_low[(lane+LANES_32-1)%LANES_32];
        has_prev = 1'b1;
      end
      gap = lane_low[lane] - prev;
      lane_range[lane] = lane_high_bad[lane];
      lane_order[lane] = has_prev && lane_low[lane] < prev;
      lane_long[lane] = has_prev && gap > BAG_LEN_MAX;
      lane_fail[lane] = lane_used[lane] && (lane_range[lane] || lane_order[lane] || lane_long[lane]);
    end
  end

  nh_find_first #(
      .N(LANES_32)
  ) u_first_fail (
      .i_vec   (lane_fail),
      .o_found (fail_found),
      .o_idx   (fail_lane),
      .o_onehot(unused_fail_onehot)
  );

  always_comb begin
    if (lane_range[fail_lane]) begin
      fail_reason = ERR_OFFSET_RANGE;
    end else if (lane_order[fail_lane]) begin
      fail_reason = ERR_OFFSET_ORDER;
    end else begin
      fail_reason = ERR_BAG_TOO_LONG;
    end
  end

  // Check stages
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_valid_r <= 1'b0;
      beat_r <= '0;
      beat_prev_r <= '0;
      beat_has_prev_r <= 1'b0;
      prev_r <= '0;
      has_prev_r <= 1'b0;
      result_valid_r <= 1'b0;
      result_fail_r <= 1'b0;
      result_reason_r <= ERR_NONE;
      result_pos_r <= '0;
      result_end_r <= '0;
      result_last_r <= 1'b0;
    end else begin
      beat_valid_r <= take;
      if (take) begin
        beat_r <= i_beat;
        beat_prev_r <= prev_r;
        beat_has_prev_r <= has_prev_r;
        prev_r <= idx64_r ? i_beat.data[i_beat.lane_hi[1:0]*64+:32]
                          : i_beat.data[i_beat.lane_hi*32+:32];
        has_prev_r <= 1'b1;
      end
      if (i_start) begin
        has_prev_r <= 1'b0;
      end

      result_valid_r <= beat_valid_r && !ending;
      result_last_r  <= beat_r.last;
      result_end_r   <= beat_r.pos + OFF_POS_W'(beat_r.lane_hi - beat_r.lane_lo) + 1'b1;
      if (beat_r.uncorrectable) begin
        result_fail_r <= 1'b1;
        result_reason_r <= ERR_CSR_ECC;
        result_pos_r <= beat_r.pos;
      end else begin
        result_fail_r <= fail_found;
        result_reason_r <= fail_reason;
        result_pos_r <= beat_r.pos + OFF_POS_W'(fail_lane - beat_r.lane_lo);
      end
    end
  end

  // The first offsets failure is held while the rows below it are unchecked,
  // and later results are dropped. A forward job has no rows to wait for.
  assign offsets_fail = held_r || (result_valid_r && result_fail_r);
  assign offsets_reason = held_r ? held_reason_r : result_reason_r;
  assign offsets_pos = held_r ? held_pos_r : result_pos_r;
  assign offsets_all = !held_r
      && (offsets_all_r || (result_valid_r && result_last_r && !result_fail_r));

  assign offsets_first = offsets_fail && (!update_r || i_rows_passed >= offsets_pos
      || (i_rows_fail && i_rows_fail_pos >= offsets_pos));
  assign rows_first = update_r && i_rows_fail && (passed_r > i_rows_fail_pos
      || offsets_all || (offsets_fail && i_rows_fail_pos < offsets_pos));
  assign fail_now = (offsets_first || rows_first) && !ending;

  always_comb begin
    o_end = '0;
    o_end.valid = fail_now;
    o_end.job = job_r;
    o_end.reason = offsets_first ? offsets_reason : i_rows_fail_reason;
    o_end.pos = POS_W'(offsets_first ? offsets_pos : i_rows_fail_pos);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= 1'b0;
      held_reason_r <= ERR_NONE;
      held_pos_r <= '0;
      passed_r <= '0;
      offsets_all_r <= 1'b0;
    end else begin
      if (!held_r && offsets_fail && !fail_now && !ending) begin
        held_r <= 1'b1;
        held_reason_r <= result_reason_r;
        held_pos_r <= result_pos_r;
      end
      if (result_valid_r && !result_fail_r && !held_r) begin
        passed_r <= result_end_r;
      end
      if (offsets_all) begin
        offsets_all_r <= 1'b1;
      end
      // Clear the outcome as the job is handed on. A job that skips the check
      // (no bags, or rejected) can take the same slot next, and a failure
      // still held here would end it.
      if (hand_off) begin
        held_r <= 1'b0;
        passed_r <= '0;
        offsets_all_r <= 1'b0;
      end
    end
  end

  always_comb begin
    state_nxt = state_r;
    unique case (state_r)
      CHECK_IDLE: begin
        if (i_start) begin
          state_nxt = CHECK_RUN;
        end
      end
      CHECK_RUN: begin
        if (ending || fail_now) begin
          state_nxt = CHECK_DRAIN;
        end else if (offsets_all && !held_r && (!update_r || i_rows_all)) begin
          state_nxt = CHECK_DONE;
        end
      end
      CHECK_DRAIN: begin
        if (!i_stream_busy) begin
          state_nxt = CHECK_DONE;
        end
      end
      CHECK_DONE: begin
        if (i_done_ready) begin
          state_nxt = CHECK_IDLE;
        end
      end
      default: state_nxt = check_state_e'('x);
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r  <= CHECK_IDLE;
      job_r    <= '0;
      idx64_r  <= 1'b0;
      update_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      if (i_start) begin
        job_r    <= i_job;
        idx64_r  <= i_idx64;
        update_r <= i_update;
      end
    end
  end

  assign o_idle = state_r == CHECK_IDLE;
  assign o_done_valid = state_r == CHECK_DONE;
  assign o_done_job = job_r;

  // Corrected offset words are counted where they are decoded
  logic unused_bits;
  assign unused_bits = beat_r.corrected;

`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == CHECK_IDLE)
  else $error("nh_csr_check: start while busy");

  a_end_in_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_end.valid |-> state_r == CHECK_RUN)
  else $error("nh_csr_check: end request for job %0d outside its check", job_r);

  a_idle_clean :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == CHECK_IDLE |-> !held_r && !offsets_all_r && !i_rows_fail)
  else $error("nh_csr_check: idle with the last job's outcome still held");

  a_done_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_done_valid && !i_done_ready |=> o_done_valid && $stable(
      o_done_job
  ))
  else $error("nh_csr_check: done changed before it was taken");

  a_beat_in_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_beat_valid |-> state_r == CHECK_RUN || state_r == CHECK_DRAIN)
  else $error("nh_csr_check: offsets beat outside a check");

  a_offsets_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      result_valid_r && !held_r && !offsets_all_r |-> result_pos_r >= passed_r)
  else $error("nh_csr_check: offsets result behind the offsets already passed");

  a_forward_no_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !update_r |-> !held_r)
  else $error("nh_csr_check: forward job held an offsets failure");

  a_done_both_passed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == CHECK_RUN && state_nxt == CHECK_DONE |-> !held_r
      && (!update_r || i_rows_all && !i_rows_fail))
  else $error("nh_csr_check: job handed on before its offsets and rows passed");

  a_lanes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      beat_valid_r |-> beat_r.lane_lo <= beat_r.lane_hi
      && (!idx64_r || int'(beat_r.lane_hi) < LANES_64))
  else $error("nh_csr_check: bad lane range");
`endif

endmodule
