// Formal harness for nh_csr_check: the first offsets pass ends a job exactly
// when its offsets break a rule of the specification, at the first failing
// position, and hands on every job that passes
module nh_fv_check
  import nh_pkg::*;
  import nh_csr_pkg::*;
(
    input logic                     i_clk,
    input logic                     i_rst_n,
    input logic                     i_start,
    input logic [   JOB_SLOT_W-1:0] i_job,
    input logic                     i_idx64,
    input logic [  OFF_COUNT_W-1:0] i_count,
    input logic [       LANE_W-1:0] i_first_lane,
    input logic [NUM_JOB_SLOTS-1:0] i_other_end,
    input logic                     i_stream_stop,
    input logic                     i_beat_valid,
    input logic [       WORD_W-1:0] i_beat_data,
    input logic                     i_beat_double,
    input logic                     i_done_ready
);

  localparam logic [63:0] OFFSET_LIMIT = 64'h1_0000_0000;
  localparam logic [63:0] GAP_LIMIT = 64'd65535;

  // States of nh_csr_check, for the helpers
  localparam logic [1:0] CHECK_IDLE = 2'd0;
  localparam logic [1:0] CHECK_RUN = 2'd1;
  localparam logic [1:0] CHECK_DRAIN = 2'd2;

  logic                     idle;
  logic                     beat_ready;
  off_beat_t                beat;
  end_req_t                 end_req;
  logic                     done_valid;
  logic [   JOB_SLOT_W-1:0] done_job;
  logic [NUM_JOB_SLOTS-1:0] ending_r;

  // The offsets stream: beats in order, whole lanes, positions without gaps
  logic                     stream_busy_r;
  logic [   JOB_SLOT_W-1:0] job_r;
  logic                     idx64_r;
  logic [  OFF_COUNT_W-1:0] left_r;
  logic [  OFF_COUNT_W-1:0] count_r;
  logic [    OFF_POS_W-1:0] pos_r;
  logic                     first_r;
  logic [       LANE_W-1:0] first_lane_r;
  logic [       LANE_W-1:0] max_lane;
  logic [       LANE_W-1:0] lane_lo;
  logic [         LANE_W:0] span;
  logic [  OFF_COUNT_W-1:0] lanes;
  logic                     beat_last;
  logic                     ending;

  assign max_lane = idx64_r ? LANE_W'(LANES_64 - 1) : LANE_W'(LANES_32 - 1);
  assign lane_lo = first_r ? first_lane_r : '0;
  assign span = (LANE_W + 1)'(max_lane) - (LANE_W + 1)'(lane_lo) + 1'b1;
  assign beat_last = left_r <= OFF_COUNT_W'(span);
  assign lanes = beat_last ? left_r : OFF_COUNT_W'(span);
  assign ending = ending_r[job_r];

  always_comb begin
    beat = '0;
    beat.data = i_beat_data;
    beat.lane_lo = lane_lo;
    beat.lane_hi = LANE_W'((LANE_W + 1)'(lane_lo) + (LANE_W + 1)'(lanes) - 1'b1);
    beat.pos = pos_r;
    beat.last = beat_last;
    beat.uncorrectable = i_beat_double;
  end

  // Forward jobs only. An UPDATE's row list is not modelled, so its inputs
  // stay idle.
  nh_csr_check u_dut (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_start           (i_start),
      .i_job             (i_job),
      .i_idx64           (i_idx64),
      .i_update          (1'b0),
      .i_ending          (ending_r),
      .o_idle            (idle),
      .i_stream_busy     (stream_busy_r),
      .i_beat_valid      (i_beat_valid),
      .o_beat_ready      (beat_ready),
      .i_beat            (beat),
      .i_rows_all        (1'b0),
      .i_rows_passed     ('0),
      .i_rows_fail       (1'b0),
      .i_rows_fail_reason(ERR_NONE),
      .i_rows_fail_pos   ('0),
      .o_end             (end_req),
      .o_done_valid      (done_valid),
      .i_done_ready      (i_done_ready),
      .o_done_job        (done_job)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stream_busy_r <= 1'b0;
      job_r         <= '0;
      idx64_r       <= 1'b0;
      left_r        <= '0;
      count_r       <= '0;
      pos_r         <= '0;
      first_r       <= 1'b0;
      first_lane_r  <= '0;
    end else begin
      if (i_beat_valid) begin
        left_r  <= left_r - lanes;
        pos_r   <= pos_r + OFF_POS_W'(lanes);
        first_r <= 1'b0;
      end
      if (i_stream_stop && (left_r == '0 || ending)) begin
        stream_busy_r <= 1'b0;
      end
      if (i_start) begin
        stream_busy_r <= 1'b1;
        job_r         <= i_job;
        idx64_r       <= i_idx64;
        left_r        <= i_count;
        count_r       <= i_count;
        pos_r         <= '0;
        first_r       <= 1'b1;
        first_lane_r  <= i_first_lane;
      end
    end
  end

  // nh_csr marks a job ending in the cycle after any source asks, the check
  // among them, and clears the mark when the slot takes its next job
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ending_r <= '0;
    end else begin
      for (int job = 0; job < NUM_JOB_SLOTS; job++) begin
        if (i_other_end[job] || end_req.valid && int'(end_req.job) == job) begin
          ending_r[job] <= 1'b1;
        end
        if (i_start && int'(i_job) == job) begin
          ending_r[job] <= 1'b0;
        end
      end
    end
  end

  // Reference: the rules of the specification, one position after another
  logic                 ref_fail_r;
  err_reason_e          ref_reason_r;
  logic [OFF_POS_W-1:0] ref_pos_r;
  logic [         63:0] ref_prev_r;
  logic                 ref_take;
  logic                 ref_fail;
  err_reason_e          ref_reason;
  logic [OFF_POS_W-1:0] ref_pos;
  logic [         63:0] ref_prev;
  logic [          1:0] ref_age_r;
  logic                 end_seen_r;

  assign ref_take = i_beat_valid && !ending && !ref_fail_r;

  always_comb begin
    logic [63:0] value;
    logic        has_prev;
    ref_fail   = 1'b0;
    ref_reason = ERR_NONE;
    ref_pos    = '0;
    ref_prev   = ref_prev_r;
    if (beat.uncorrectable) begin
      ref_fail   = 1'b1;
      ref_reason = ERR_CSR_ECC;
      ref_pos    = beat.pos;
    end
    for (int lane = 0; lane < LANES_32; lane++) begin
      if (!ref_fail && LANE_W'(lane) >= beat.lane_lo && LANE_W'(lane) <= beat.lane_hi
          && (!idx64_r || lane < LANES_64)) begin
        value = idx64_r ? beat.data[lane*64+:64] : 64'($signed(beat.data[lane*32+:32]));
        has_prev = beat.pos != '0 || LANE_W'(lane) != beat.lane_lo;
        ref_pos = beat.pos + OFF_POS_W'(LANE_W'(lane) - beat.lane_lo);
        if ($signed(value) < 0 || value >= OFFSET_LIMIT) begin
          ref_fail   = 1'b1;
          ref_reason = ERR_OFFSET_RANGE;
        end else if (has_prev && value < ref_prev) begin
          ref_fail   = 1'b1;
          ref_reason = ERR_OFFSET_ORDER;
        end else if (has_prev && value - ref_prev > GAP_LIMIT) begin
          ref_fail   = 1'b1;
          ref_reason = ERR_BAG_TOO_LONG;
        end
        ref_prev = value;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ref_fail_r   <= 1'b0;
      ref_reason_r <= ERR_NONE;
      ref_pos_r    <= '0;
      ref_prev_r   <= '0;
      ref_age_r    <= '0;
      end_seen_r   <= 1'b0;
    end else begin
      if (ref_take) begin
        ref_fail_r   <= ref_fail;
        ref_reason_r <= ref_reason;
        ref_pos_r    <= ref_pos;
        ref_prev_r   <= ref_prev;
      end
      if (ref_fail_r && ref_age_r != '1) begin
        ref_age_r <= ref_age_r + 1'b1;
      end
      if (end_req.valid) begin
        end_seen_r <= 1'b1;
      end
      if (i_start) begin
        ref_fail_r <= 1'b0;
        ref_age_r  <= '0;
        end_seen_r <= 1'b0;
      end
    end
  end

`ifdef FORMAL
  logic first_cycle_r = 1'b1;

  always_ff @(posedge i_clk) begin
    first_cycle_r <= 1'b0;
  end

  // Contract of nh_csr and the stream: a job starts only with the check idle
  // and the stream drained, has 2 to 65,536 offsets (no bag means no check),
  // and its beats come only while some are left
  always_comb begin
    if (first_cycle_r) begin
      m_reset_first : assume (!i_rst_n);
    end
    if (i_rst_n) begin
      m_start_idle : assume (!i_start || idle && !stream_busy_r);
      m_count : assume (!i_start || i_count >= 2 && i_count <= OFF_COUNT_W'(1 << BAG_W));
      m_first_lane : assume (!i_start || !i_idx64 || int'(i_first_lane) < LANES_64);
      m_beat_left : assume (!i_beat_valid || stream_busy_r && left_r != '0 && !i_start);
    end
  end

  // Helpers: the check's last offset and pipeline against the reference
  always_comb begin
    if (i_rst_n && !first_cycle_r) begin
      a_end_match :
      assert (!end_req.valid || ref_fail_r && end_req.reason == ref_reason_r
          && end_req.pos == POS_W'(ref_pos_r) && end_req.job == job_r);
      a_end_once : assert (!end_req.valid || !end_seen_r);
      a_end_prompt : assert (!(ref_fail_r && ref_age_r == 2'd1 && !ending) || end_req.valid);
      a_done_clean : assert (!done_valid || ending || !ref_fail_r && left_r == '0);
      a_done_job : assert (!done_valid || done_job == job_r);
      a_beat_taken : assert (!i_beat_valid || beat_ready);
      h_end_seen : assert (!end_seen_r || ending);
      h_age : assert ((ref_fail_r || ref_age_r == '0) && (!ref_fail_r || ending || ref_age_r <= 2'd1));
      h_job : assert (u_dut.state_r == CHECK_IDLE || u_dut.job_r == job_r && u_dut.idx64_r == idx64_r);
      h_run_busy : assert (u_dut.state_r != CHECK_RUN || stream_busy_r || left_r == '0 || ending);
      h_drain : assert (u_dut.state_r != CHECK_DRAIN || ending);
      h_done_busy :
      assert (u_dut.state_r == CHECK_RUN || u_dut.state_r == CHECK_DRAIN || !stream_busy_r
          || left_r == '0);
      h_idle_pipe : assert (u_dut.state_r != CHECK_IDLE || !u_dut.beat_valid_r && !u_dut.result_valid_r);
      h_idle_clean : assert (u_dut.state_r != CHECK_IDLE || !u_dut.offsets_all_r);
      h_stage1 : assert (!ref_fail_r || ending || ref_age_r != 2'd0 || u_dut.beat_valid_r);
      h_stage2 :
      assert (!ref_fail_r || ending || ref_age_r != 2'd1 || u_dut.result_valid_r
          && u_dut.result_fail_r && u_dut.result_reason_r == ref_reason_r
          && u_dut.result_pos_r == ref_pos_r);
      h_prev :
      assert (u_dut.state_r != CHECK_RUN || ending || ref_fail_r
          || u_dut.has_prev_r == (pos_r != '0) && (pos_r == '0 || u_dut.prev_r == ref_prev_r[31:0]
          && ref_prev_r[63:32] == '0));
      h_forward :
      assert (!u_dut.update_r && !u_dut.held_r
          && (u_dut.state_r != CHECK_RUN || !u_dut.offsets_all_r));
      h_first_lane : assert (!stream_busy_r || !first_r || first_lane_r <= max_lane);
      h_count :
      assert (!stream_busy_r || {1'b0, pos_r} + {1'b0, left_r} == {1'b0, count_r}
          && count_r >= 2 && count_r <= OFF_COUNT_W'(1 << BAG_W));
    end
  end

  always_comb begin
    c_order : cover (i_rst_n && end_req.valid && end_req.reason == ERR_OFFSET_ORDER && idx64_r
        && end_req.pos > 17'd4);
    c_long : cover (i_rst_n && end_req.valid && end_req.reason == ERR_BAG_TOO_LONG && !idx64_r
        && end_req.pos > 17'd8);
    c_range : cover (i_rst_n && end_req.valid && end_req.reason == ERR_OFFSET_RANGE
        && end_req.pos == 17'd0);
    c_ecc : cover (i_rst_n && end_req.valid && end_req.reason == ERR_CSR_ECC && end_req.pos != '0);
    c_done : cover (i_rst_n && done_valid && !ending && pos_r > 17'd8);
  end
`else
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge i_clk) reset_seen <= reset_seen || !i_rst_n;

  m_start_idle :
  assume property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      i_start |-> idle && !stream_busy_r && i_count >= 2 && i_count <= OFF_COUNT_W'(1 << BAG_W)
      && (!i_idx64 || int'(i_first_lane) < LANES_64))
  else $error("nh_fv_check: job started while the check was busy, or with a bad count");

  m_beat_left :
  assume property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      i_beat_valid |-> stream_busy_r && left_r != '0 && !i_start)
  else $error("nh_fv_check: offsets beat with none left");

  a_end_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      end_req.valid |-> ref_fail_r && end_req.reason == ref_reason_r
      && end_req.pos == POS_W'(ref_pos_r) && end_req.job == job_r)
  else $error("nh_fv_check: end %0d at %0d, reference %0d at %0d", end_req.reason, end_req.pos,
                ref_reason_r, ref_pos_r);

  a_end_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      end_req.valid |-> !end_seen_r)
  else $error("nh_fv_check: job of slot %0d ended twice", job_r);

  // The failing beat is checked two cycles after it was taken
  a_end_prompt :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      ref_take && ref_fail ##1 !ending [* 2] |-> end_req.valid)
  else $error("nh_fv_check: malformed offsets at %0d not reported", ref_pos_r);

  a_done_clean :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      done_valid && !ending |-> !ref_fail_r && left_r == '0 && done_job == job_r)
  else $error("nh_fv_check: job of slot %0d handed on with bad or unchecked offsets", job_r);

  a_beat_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      i_beat_valid |-> beat_ready)
  else $error("nh_fv_check: offsets beat refused");
`endif

endmodule
