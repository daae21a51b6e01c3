// Formal harness for nh_csr_open, the second offsets pass: bags open in
// order with the start and length their offsets give, none opens once the job
// ends or past a malformed offset, a malformed offset ends the job at its
// position, and every job taken ends with one end-of-job item
module nh_fv_open
  import nh_pkg::*;
  import nh_csr_pkg::*;
(
    input logic                     i_clk,
    input logic                     i_rst_n,
    input logic                     i_job_offer,
    input logic [   JOB_SLOT_W-1:0] i_job,
    input logic [        BAG_W-1:0] i_num_bags,
    input logic                     i_idx64,
    input logic                     i_wsum,
    input logic [       ADDR_W-1:0] i_indices_addr,
    input logic [       ADDR_W-1:0] i_weights_addr,
    input logic                     i_offer_ending,
    input logic [NUM_JOB_SLOTS-1:0] i_other_end,
    input logic [       LANE_W-1:0] i_first_lane,
    input logic                     i_stream_stop,
    input logic                     i_beat_offer,
    input logic [       WORD_W-1:0] i_beat_data,
    input logic                     i_beat_double,
    input logic                     i_item_ready
);

  localparam logic [63:0] OFFSET_LIMIT = 64'h1_0000_0000;
  localparam logic [63:0] GAP_LIMIT = 64'd65535;

  // States of nh_csr_open, for the helpers
  localparam logic [1:0] OPEN_IDLE = 2'd0;
  localparam logic [1:0] OPEN_RUN = 2'd1;
  localparam logic [1:0] OPEN_DRAIN = 2'd2;
  localparam logic [1:0] OPEN_EOJ = 2'd3;

  job_ctx_t   [NUM_JOB_SLOTS-1:0] ctx_r;
  logic       [NUM_JOB_SLOTS-1:0] ending_r;
  logic                           job_valid_r;
  logic       [   JOB_SLOT_W-1:0] job_slot_r;
  logic                           job_ready;
  logic                           stream_start;
  logic       [   JOB_SLOT_W-1:0] stream_job;
  logic                           beat_ready;
  end_req_t                       end_req;
  logic                           item_valid;
  open_item_t                     item;

  // The offsets stream: beats in order, held until taken
  logic                           stream_busy_r;
  logic       [   JOB_SLOT_W-1:0] run_job_r;
  logic                           idx64_r;
  logic       [  OFF_COUNT_W-1:0] left_r;
  logic       [  OFF_COUNT_W-1:0] count_r;
  logic       [    OFF_POS_W-1:0] pos_r;
  logic                           first_r;
  logic       [       LANE_W-1:0] first_lane_r;
  logic                           beat_valid_r;
  off_beat_t                      beat_r;
  off_beat_t                      beat_next;
  logic                           beat_load;
  logic       [       LANE_W-1:0] max_lane;
  logic       [       LANE_W-1:0] lane_lo;
  logic       [         LANE_W:0] span;
  logic       [  OFF_COUNT_W-1:0] lanes;
  logic                           beat_last;
  logic                           ending;

  assign ending = ending_r[run_job_r];
  assign max_lane = idx64_r ? LANE_W'(LANES_64 - 1) : LANE_W'(LANES_32 - 1);
  assign lane_lo = first_r ? first_lane_r : '0;
  assign span = (LANE_W + 1)'(max_lane) - (LANE_W + 1)'(lane_lo) + 1'b1;
  assign beat_last = left_r <= OFF_COUNT_W'(span);
  assign lanes = beat_last ? left_r : OFF_COUNT_W'(span);
  assign beat_load = i_rst_n && i_beat_offer && stream_busy_r && left_r != '0
      && (!beat_valid_r || beat_ready);

  always_comb begin
    beat_next = '0;
    beat_next.data = i_beat_data;
    beat_next.lane_lo = lane_lo;
    beat_next.lane_hi = LANE_W'((LANE_W + 1)'(lane_lo) + (LANE_W + 1)'(lanes) - 1'b1);
    beat_next.pos = pos_r;
    beat_next.last = beat_last;
    beat_next.uncorrectable = i_beat_double;
  end

  nh_csr_open u_dut (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_job_ctx     (ctx_r),
      .i_ending      (ending_r),
      .i_job_valid   (job_valid_r),
      .o_job_ready   (job_ready),
      .i_job         (job_slot_r),
      .o_stream_start(stream_start),
      .o_stream_job  (stream_job),
      .i_stream_busy (stream_busy_r),
      .i_beat_valid  (beat_valid_r),
      .o_beat_ready  (beat_ready),
      .i_beat        (beat_r),
      .o_end         (end_req),
      .o_item_valid  (item_valid),
      .i_item_ready  (i_item_ready),
      .o_item        (item)
  );

  // Checked jobs wait in order. A slot comes back only after its job has
  // gone through the whole pipeline, so never while the pass still runs it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_valid_r <= 1'b0;
      job_slot_r  <= '0;
      ctx_r       <= '0;
      ending_r    <= '0;
    end else begin
      for (int job = 0; job < NUM_JOB_SLOTS; job++) begin
        if (i_other_end[job] || end_req.valid && int'(end_req.job) == job) begin
          ending_r[job] <= 1'b1;
        end
      end
      if (job_valid_r && job_ready) begin
        job_valid_r <= 1'b0;
      end
      if (!job_valid_r && i_job_offer) begin
        job_valid_r <= 1'b1;
        job_slot_r <= i_job;
        ctx_r[i_job] <= '0;
        ctx_r[i_job].num_bags <= i_num_bags;
        ctx_r[i_job].idx64 <= i_idx64;
        ctx_r[i_job].pool <= i_wsum ? POOL_WSUM : POOL_SUM;
        ctx_r[i_job].indices_addr <= i_indices_addr;
        ctx_r[i_job].weights_addr <= i_weights_addr;
        ending_r[i_job] <= i_offer_ending;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stream_busy_r <= 1'b0;
      run_job_r     <= '0;
      idx64_r       <= 1'b0;
      left_r        <= '0;
      count_r       <= '0;
      pos_r         <= '0;
      first_r       <= 1'b0;
      first_lane_r  <= '0;
      beat_valid_r  <= 1'b0;
      beat_r        <= '0;
    end else begin
      if (beat_valid_r && beat_ready) begin
        beat_valid_r <= 1'b0;
      end
      if (beat_load) begin
        beat_valid_r <= 1'b1;
        beat_r       <= beat_next;
        left_r       <= left_r - lanes;
        pos_r        <= pos_r + OFF_POS_W'(lanes);
        first_r      <= 1'b0;
      end
      if (i_stream_stop && (left_r == '0 || ending) && !beat_valid_r && !beat_load) begin
        stream_busy_r <= 1'b0;
      end
      if (job_valid_r && job_ready) begin
        run_job_r <= job_slot_r;
      end
      if (stream_start) begin
        stream_busy_r <= 1'b1;
        idx64_r       <= ctx_r[stream_job].idx64;
        left_r        <= OFF_COUNT_W'(ctx_r[stream_job].num_bags) + 1'b1;
        count_r       <= OFF_COUNT_W'(ctx_r[stream_job].num_bags) + 1'b1;
        pos_r         <= '0;
        first_r       <= 1'b1;
        first_lane_r  <= i_first_lane;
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
  logic [        BAG_W:0] bags_r;
  logic                 end_seen_r;
  logic                 eoj_seen_r;
  logic                 eoj_push;
  logic                 stream_done_r;
  logic [         63:0] beat_prev_r;
  logic [    POS_W-1:0] bag_start_r;
  logic [BAG_LEN_W-1:0] bag_len_r;

  assign ref_take = beat_load && !ending && !ref_fail_r;
  assign eoj_push = u_dut.state_r == OPEN_EOJ && u_dut.out_free;

  typedef struct packed {
    logic fail;
    err_reason_e reason;
    logic [OFF_POS_W-1:0] pos;
    logic [63:0] last;
  } verdict_t;

  // First failing position of a beat, given the offset before it
  function automatic verdict_t check_beat(input off_beat_t beat, input logic [63:0] prev,
                                          input logic idx64);
    verdict_t verdict;
    logic [63:0] value;
    logic [OFF_POS_W-1:0] pos;
    verdict = '0;
    verdict.reason = ERR_NONE;
    verdict.last = prev;
    if (beat.uncorrectable) begin
      verdict.fail   = 1'b1;
      verdict.reason = ERR_CSR_ECC;
      verdict.pos    = beat.pos;
    end
    for (int lane = 0; lane < LANES_32; lane++) begin
      if (!verdict.fail && LANE_W'(lane) >= beat.lane_lo && LANE_W'(lane) <= beat.lane_hi
          && (!idx64 || lane < LANES_64)) begin
        value = idx64 ? beat.data[lane*64+:64] : 64'($signed(beat.data[lane*32+:32]));
        pos = beat.pos + OFF_POS_W'(LANE_W'(lane) - beat.lane_lo);
        verdict.pos = pos;
        if ($signed(value) < 0 || value >= OFFSET_LIMIT) begin
          verdict.fail   = 1'b1;
          verdict.reason = ERR_OFFSET_RANGE;
        end else if (pos != '0 && value < verdict.last) begin
          verdict.fail   = 1'b1;
          verdict.reason = ERR_OFFSET_ORDER;
        end else if (pos != '0 && value - verdict.last > GAP_LIMIT) begin
          verdict.fail   = 1'b1;
          verdict.reason = ERR_BAG_TOO_LONG;
        end
        verdict.last = value;
      end
    end
    if (!verdict.fail) begin
      verdict.pos = '0;
    end
    return verdict;
  endfunction

  verdict_t ref_next;

  assign ref_next = check_beat(beat_next, ref_prev_r, idx64_r);
  assign ref_fail = ref_next.fail;
  assign ref_reason = ref_next.reason;
  assign ref_pos = ref_next.pos;
  assign ref_prev = ref_next.last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ref_fail_r      <= 1'b0;
      ref_reason_r    <= ERR_NONE;
      ref_pos_r       <= '0;
      ref_prev_r      <= '0;
      bags_r          <= '0;
      end_seen_r      <= 1'b0;
      eoj_seen_r      <= 1'b0;
      stream_done_r   <= 1'b0;
      beat_prev_r     <= '0;
    end else begin
      if (ref_take) begin
        beat_prev_r     <= ref_prev_r;
        ref_fail_r      <= ref_fail;
        ref_reason_r    <= ref_reason;
        ref_pos_r       <= ref_pos;
        ref_prev_r      <= ref_prev;
      end
      if (u_dut.bag_move) begin
        bags_r <= bags_r + 1'b1;
      end
      if (end_req.valid) begin
        end_seen_r <= 1'b1;
      end
      if (eoj_push) begin
        eoj_seen_r <= 1'b1;
      end
      if (job_valid_r && job_ready) begin
        ref_fail_r      <= 1'b0;
        ref_prev_r      <= '0;
        bags_r          <= '0;
        end_seen_r      <= 1'b0;
        eoj_seen_r      <= 1'b0;
        stream_done_r   <= !stream_start;
      end else if (stream_busy_r && !beat_valid_r && left_r == '0) begin
        stream_done_r <= 1'b1;
      end
    end
  end

  // The walk of nh_csr_open over the held beat
  logic [OFF_POS_W-1:0] walked;
  logic [   LANE_W-1:0] walk_lane;
  logic [         63:0] walk_prev;
  logic [         63:0] walk_value;
  logic [         63:0] beat_end_value;
  logic                 running;
  logic                 bag_made;

  assign running = u_dut.state_r == OPEN_RUN && !ending;
  assign walked = u_dut.elem_r - beat_r.pos;
  assign walk_lane = beat_r.lane_lo + LANE_W'(walked);

  // The bag made by a step of the walk: its start is the offset walked
  // before, its length the gap to the offset walked now
  assign walk_value = idx64_r ? beat_r.data[walk_lane[1:0]*64+:64]
                              : 64'($signed(beat_r.data[walk_lane*32+:32]));
  assign beat_end_value = idx64_r ? beat_r.data[beat_r.lane_hi[1:0]*64+:64]
                                  : 64'($signed(beat_r.data[beat_r.lane_hi*32+:32]));
  assign bag_made = u_dut.walk && !u_dut.walk_fail && u_dut.elem_r != '0;

  always_ff @(posedge i_clk) begin
    if (bag_made) begin
      bag_start_r <= POS_W'(walk_prev[31:0]);
      bag_len_r   <= BAG_LEN_W'(walk_value[31:0] - walk_prev[31:0]);
    end
  end

  always_comb begin
    logic [LANE_W-1:0] lane;
    lane = walk_lane - 1'b1;
    if (walked == '0) begin
      walk_prev = beat_prev_r;
    end else if (idx64_r) begin
      walk_prev = beat_r.data[lane[1:0]*64+:64];
    end else begin
      walk_prev = 64'($signed(beat_r.data[lane*32+:32]));
    end
  end

`ifdef FORMAL
  logic first_cycle_r = 1'b1;

  always_ff @(posedge i_clk) begin
    first_cycle_r <= 1'b0;
  end

  // Contract of nh_csr: a slot is offered again only once the pass is done
  // with it, and its stream starts at a lane that exists
  always_comb begin
    if (first_cycle_r) begin
      m_reset_first : assume (!i_rst_n);
    end
    if (i_rst_n) begin
      m_offer_new :
      assume (!(i_job_offer && !job_valid_r) || u_dut.state_r == OPEN_IDLE || i_job != run_job_r);
      m_first_lane :
      assume (!stream_start || !ctx_r[stream_job].idx64 || int'(i_first_lane) < LANES_64);
    end
  end

  always_comb begin
    if (i_rst_n && !first_cycle_r) begin
      h_idle :
      assert (u_dut.state_r != OPEN_IDLE && u_dut.state_r != OPEN_EOJ
          || !stream_busy_r && !beat_valid_r && !u_dut.bag_valid_r);
      h_job : assert (u_dut.state_r == OPEN_IDLE || u_dut.job_r == run_job_r && !eoj_seen_r);
      h_end_seen : assert (!end_seen_r || ending || u_dut.state_r == OPEN_IDLE);
      h_drain : assert (u_dut.state_r != OPEN_DRAIN || ending || !u_dut.bag_valid_r
          || stream_busy_r || stream_done_r);
      h_count :
      assert (!stream_busy_r || {1'b0, pos_r} + {1'b0, left_r} == {1'b0, count_r}
          && count_r == OFF_COUNT_W'(ctx_r[run_job_r].num_bags) + 1'b1
          && idx64_r == ctx_r[run_job_r].idx64
          && (!first_r || first_lane_r <= max_lane) && (first_r == (pos_r == '0)));
      h_beat :
      assert (!beat_valid_r || stream_busy_r && beat_r.lane_lo <= beat_r.lane_hi
          && beat_r.lane_hi <= max_lane
          && pos_r == beat_r.pos + OFF_POS_W'(beat_r.lane_hi - beat_r.lane_lo) + 1'b1
          && beat_r.last == (left_r == '0) && (beat_r.pos == '0 || beat_r.lane_lo == '0)
          && (beat_r.last || beat_r.lane_hi == max_lane));
      h_walk :
      assert (!running || stream_busy_r && u_dut.elem_r < count_r && (beat_valid_r
          ? u_dut.elem_r >= beat_r.pos && walked <= OFF_POS_W'(beat_r.lane_hi - beat_r.lane_lo)
            && u_dut.lane_started_r == (walked != '0)
            && (walked == '0 || u_dut.lane_r == walk_lane)
          : u_dut.elem_r == pos_r && !u_dut.lane_started_r));
      h_prev :
      assert (!running || u_dut.elem_r == '0
          || (beat_valid_r ? u_dut.prev_r == walk_prev[31:0] && walk_prev[63:32] == '0
              : !ref_fail_r && u_dut.prev_r == ref_prev_r[31:0] && ref_prev_r[63:32] == '0));
      h_ref_beat :
      assert (!running || !beat_valid_r || check_beat(beat_r, beat_prev_r, idx64_r)
          == {ref_fail_r, ref_reason_r, ref_fail_r ? ref_pos_r : OFF_POS_W'(0), ref_prev_r}
          && (beat_r.pos == '0 || beat_prev_r[63:32] == '0));
      h_bags :
      assert (!running || (u_dut.elem_r == '0
          ? u_dut.bag_r == '0 && !u_dut.bag_valid_r && bags_r == '0
          : 32'(u_dut.bag_r) == 32'(u_dut.elem_r) - 1
            && 32'(bags_r) + 32'(u_dut.bag_valid_r) == 32'(u_dut.bag_r)
            && (!u_dut.bag_valid_r || u_dut.bag_num_r == bags_r[BAG_W-1:0])));
      h_done :
      assert (u_dut.state_r != OPEN_EOJ && u_dut.state_r != OPEN_DRAIN || ending
          || !ref_fail_r && 32'(bags_r) + 32'(u_dut.bag_valid_r) == 32'(ctx_r[run_job_r].num_bags)
          && (u_dut.state_r != OPEN_EOJ || stream_done_r)
          && (u_dut.state_r != OPEN_DRAIN || left_r == '0 && !beat_valid_r
              && (!u_dut.bag_valid_r || u_dut.bag_num_r == bags_r[BAG_W-1:0])));
      h_bag :
      assert (!u_dut.bag_valid_r || u_dut.bag_start_r == bag_start_r
          && u_dut.bag_len_r == bag_len_r);
      h_fail :
      assert (!running || !ref_fail_r || beat_valid_r && ref_pos_r >= u_dut.elem_r
          && ref_pos_r >= beat_r.pos
          && ref_pos_r - beat_r.pos <= OFF_POS_W'(beat_r.lane_hi - beat_r.lane_lo));
      a_end_match :
      assert (!end_req.valid || ref_fail_r && end_req.reason == ref_reason_r
          && end_req.pos == POS_W'(ref_pos_r) && end_req.job == run_job_r && !end_seen_r);
      a_bag_order :
      assert (!u_dut.bag_move || u_dut.bag_item.bag.bag == bags_r[BAG_W-1:0]
          && u_dut.bag_item.bag.job == run_job_r
          && bags_r < (BAG_W + 1)'(ctx_r[run_job_r].num_bags));
      a_bag_open :
      assert (!u_dut.bag_move || !ending
          && !(ref_fail_r && 32'(ref_pos_r) <= 32'(bags_r) + 1));
      a_bag_fields :
      assert (!u_dut.bag_move || u_dut.bag_item.bag.pos == bag_start_r
          && u_dut.bag_item.bag.len == bag_len_r);
      a_eoj_once :
      assert (!eoj_push || !eoj_seen_r && u_dut.job_r == run_job_r && !stream_busy_r);
      a_eoj_clean :
      assert (!eoj_push || ending || !ref_fail_r && stream_done_r
          && bags_r == (BAG_W + 1)'(ctx_r[run_job_r].num_bags));
      a_beat_in_pass : assert (!beat_valid_r || u_dut.state_r == OPEN_RUN
          || u_dut.state_r == OPEN_DRAIN);
    end
  end

  always_comb begin
    c_bag_long : cover (i_rst_n && u_dut.bag_move && bags_r > 2 && u_dut.bag_item.bag.len > 30);
    c_end_late : cover (i_rst_n && end_req.valid && bags_r > 1);
    c_eoj_full : cover (i_rst_n && eoj_push && !ending && bags_r > 2);
    c_eoj_ended : cover (i_rst_n && eoj_push && ending && bags_r != '0);
  end
`else
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge i_clk) reset_seen <= reset_seen || !i_rst_n;

  m_offer_new :
  assume property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      i_job_offer && !job_valid_r && u_dut.state_r != OPEN_IDLE |-> i_job != run_job_r)
  else $error("nh_fv_open: slot %0d offered while the pass still runs it", i_job);

  a_end_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      end_req.valid |-> ref_fail_r && end_req.reason == ref_reason_r
      && end_req.pos == POS_W'(ref_pos_r) && end_req.job == run_job_r && !end_seen_r)
  else $error("nh_fv_open: end %0d at %0d, reference %0d at %0d", end_req.reason, end_req.pos,
                ref_reason_r, ref_pos_r);

  a_bag_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      u_dut.bag_move |-> u_dut.bag_item.bag.bag == bags_r[BAG_W-1:0]
      && u_dut.bag_item.bag.job == run_job_r && bags_r < (BAG_W + 1)'(ctx_r[run_job_r].num_bags))
  else $error("nh_fv_open: bag %0d opened out of order", u_dut.bag_item.bag.bag);

  // k <= max(p - 1, 0): a bag opens only after both its offsets passed
  a_bag_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      u_dut.bag_move |-> !ending && !(ref_fail_r && 32'(ref_pos_r) <= 32'(bags_r) + 1))
  else $error("nh_fv_open: bag %0d opened after the job ended or past its failed offset", bags_r);

  // A bag holds positions o[b] to o[b+1] - 1
  a_bag_fields :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      u_dut.bag_move |-> u_dut.bag_item.bag.pos == bag_start_r
      && u_dut.bag_item.bag.len == bag_len_r)
  else $error("nh_fv_open: bag %0d opened with the wrong start or length", bags_r);

  a_eoj_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      eoj_push |-> !eoj_seen_r && u_dut.job_r == run_job_r && !stream_busy_r)
  else $error("nh_fv_open: second end of job, or one with its stream busy, slot %0d", run_job_r);

  a_eoj_clean :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      eoj_push && !ending |-> !ref_fail_r && stream_done_r
      && bags_r == (BAG_W + 1)'(ctx_r[run_job_r].num_bags))
  else $error("nh_fv_open: job of slot %0d ended without all its bags", run_job_r);

  a_beat_in_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      beat_valid_r |-> u_dut.state_r == OPEN_RUN || u_dut.state_r == OPEN_DRAIN)
  else $error("nh_fv_open: offsets beat outside the pass");
`endif

endmodule
