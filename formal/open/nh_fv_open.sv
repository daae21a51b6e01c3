// Formal harness for nh_csr_open, the second offsets pass, and nh_csr_bases,
// which gives each bag of a delta job its base: bags open in order with the
// start and length their offsets give, none opens once the job ends or past a
// malformed offset, a malformed offset ends the job at its position, every
// job taken ends with one end-of-job item, and every delta bag leaves with its
// own base while an uncorrectable base word ends the job before its bag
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
    input logic                     i_delta,
    input logic [              1:0] i_code_w,
    input logic [       ADDR_W-1:0] i_bases_addr,
    input logic [       ADDR_W-1:0] i_indices_addr,
    input logic [       ADDR_W-1:0] i_weights_addr,
    input logic                     i_offer_ending,
    input logic [NUM_JOB_SLOTS-1:0] i_other_end,
    input logic [       LANE_W-1:0] i_first_lane,
    input logic                     i_stream_stop,
    input logic                     i_beat_offer,
    input logic [       WORD_W-1:0] i_beat_data,
    input logic                     i_beat_double,
    input logic                     i_base_stop,
    input logic                     i_base_take_offer,
    input logic                     i_base_land_offer,
    input logic [       WORD_W-1:0] i_base_land_data,
    input logic [              1:0] i_base_land_flip,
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
  logic                           item_ready;

  // Bases and the join
  logic                           bases_start;
  logic                           base_req_take;
  logic                           bases_busy;
  logic                           base_req_valid;
  read_req_t                      base_req;
  logic                           base_land_valid;
  logic       [  OFF_ENTRY_W-1:0] base_land_entry;
  logic                           base_land_last;
  logic       [       CODE_W-1:0] base_land_code;
  logic                           based_valid;
  open_item_t                     based;
  end_req_t                       base_end;
  logic                           base_single;
  logic                           base_double;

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
      .i_stream_busy (stream_busy_r || bases_busy),
      .i_beat_valid  (beat_valid_r),
      .o_beat_ready  (beat_ready),
      .i_beat        (beat_r),
      .o_end         (end_req),
      .o_item_valid  (item_valid),
      .i_item_ready  (item_ready),
      .o_item        (item)
  );

  // Forward jobs only
  logic [NUM_JOB_SLOTS-1:0] ctx_update;

  always_comb begin
    for (int job = 0; job < NUM_JOB_SLOTS; job++) begin
      ctx_update[job] = ctx_r[job].update;
    end
  end

  // Bases of a delta job are read beside its offsets, as nh_csr starts them.
  // Forward jobs only: an UPDATE's row list, which can have 64-bit lanes, is
  // not modelled.
  assign bases_start = stream_start && ctx_r[stream_job].delta;

  nh_csr_bases u_bases (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (bases_start),
      .i_job       (stream_job),
      .i_addr      (ctx_r[stream_job].bases_addr),
      .i_count     (ctx_r[stream_job].num_bags),
      .i_idx64     (1'b0),
      .i_ending    (ending_r),
      .o_busy      (bases_busy),
      .o_req_valid (base_req_valid),
      .i_req_take  (base_req_take),
      .o_req       (base_req),
      .i_land_valid(base_land_valid),
      .i_land_entry(base_land_entry),
      .i_land_last (base_land_last),
      .i_land_code (base_land_code),
      .i_item_valid(item_valid),
      .o_item_ready(item_ready),
      .i_item      (item),
      .o_item_valid(based_valid),
      .i_item_ready(i_item_ready),
      .o_item      (based),
      .o_end       (base_end),
      .o_ecc_single(base_single),
      .o_ecc_double(base_double)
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
        if (i_other_end[job] || end_req.valid && int'(end_req.job) == job
            || base_end.valid && int'(base_end.job) == job) begin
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

        // As dispatch leaves them: CODE_W 3 and unaligned bases are rejected there
        ctx_r[i_job].delta <= i_delta;
        ctx_r[i_job].code_w <= (i_delta && i_code_w != 2'd3) ? code_w_e'(i_code_w) : CODE_8;
        ctx_r[i_job].bases_addr <= i_delta ? {i_bases_addr[ADDR_W-1:2], 2'b00} : '0;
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


  // Control memory of the bases stream. In the proof the stream is cut at its
  // beats and busy flag, so nothing is read there. In simulation bursts land
  // in the order taken, one beat a cycle at most, now and then with one bit
  // (corrected) or two bits of a granule (uncorrectable) flipped.

`ifdef FORMAL
  assign base_req_take   = 1'b0;
  assign base_land_valid = 1'b0;
  assign base_land_entry = '0;
  assign base_land_last  = 1'b0;
  assign base_land_code  = '0;

  logic unused_base_mem;
  assign unused_base_mem = ^{i_base_take_offer, i_base_land_offer, i_base_land_data,
                             i_base_land_flip, base_req_valid, base_req};
`else
  localparam int BASE_MEM_DEPTH = 4;

  typedef struct packed {
    logic [OFF_ENTRY_W-1:0] entry;
    logic [BURST_W-1:0] beats;
  } base_burst_t;

  base_burst_t [BASE_MEM_DEPTH-1:0] base_mem_r;
  logic        [               1:0] base_mem_head_r;
  logic        [               2:0] base_mem_count_r;
  logic        [       BURST_W-1:0] base_mem_beat_r;
  logic        [        CODE_W-1:0] base_clean_code;
  logic        [        CODE_W-1:0] base_flip;

  assign base_req_take = i_rst_n && i_base_take_offer && base_req_valid
      && int'(base_mem_count_r) < BASE_MEM_DEPTH;
  assign base_land_valid = i_rst_n && i_base_land_offer && base_mem_count_r != '0;
  assign base_land_entry = base_mem_r[base_mem_head_r].entry + OFF_ENTRY_W'(base_mem_beat_r);
  assign base_land_last = base_mem_beat_r == base_mem_r[base_mem_head_r].beats - 1'b1;

  nh_secded_enc_wide #(
      .DATA_W   (WORD_W),
      .GRANULE_W(GRANULE_W)
  ) u_base_enc (
      .i_data(i_base_land_data),
      .o_code(base_clean_code)
  );

  assign base_flip = (i_base_land_flip == 2'd1) ? CODE_W'(2'b01)
                   : (i_base_land_flip == 2'd2) ? CODE_W'(2'b11) : '0;
  assign base_land_code = base_clean_code ^ base_flip;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      base_mem_head_r  <= '0;
      base_mem_count_r <= '0;
      base_mem_beat_r  <= '0;
    end else begin
      logic pop;
      pop = base_land_valid && base_land_last;
      base_mem_head_r  <= base_mem_head_r + 2'(pop);
      base_mem_count_r <= base_mem_count_r + 3'(base_req_take) - 3'(pop);
      if (base_land_valid) begin
        base_mem_beat_r <= pop ? '0 : base_mem_beat_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (base_req_take) begin
      base_mem_r[base_mem_head_r+base_mem_count_r[1:0]] <= '{
          entry: base_req.entry,
          beats: base_req.beats
      };
    end
  end
`endif

  // The beats of the bases stream as nh_csr_stream sends them: in order from
  // position 0, the first from the lane of BASES, each held until taken
  logic                   base_beat_valid;
  off_beat_t              base_beat;
  logic                   base_beat_ready;
  logic [ JOB_SLOT_W-1:0] bb_job_r;
  logic [OFF_COUNT_W-1:0] bb_left_r;
  logic [  OFF_POS_W-1:0] bb_pos_r;
  logic                   bb_first_r;
  logic [     LANE_W-1:0] bb_first_lane_r;
  logic                   bb_start_r;
  logic                   bb_busy_r;
  logic                   bb_held_r;
  off_beat_t              bb_prev_r;
  logic                   bb_drop_ok_r;
  logic [     LANE_W-1:0] bb_lo;
  logic [       LANE_W:0] bb_span;
  logic                   bb_last;
  logic [OFF_COUNT_W-1:0] bb_lanes;
  logic                   bb_shape;

  assign base_beat_valid = u_bases.beat_valid;
  assign base_beat = u_bases.beat;
  assign base_beat_ready = u_bases.beat_ready;

  assign bb_lo = bb_first_r ? bb_first_lane_r : '0;
  assign bb_span = (LANE_W + 1)'(LANES_32) - (LANE_W + 1)'(bb_lo);
  assign bb_last = bb_left_r <= OFF_COUNT_W'(bb_span);
  assign bb_lanes = bb_last ? bb_left_r : OFF_COUNT_W'(bb_span);
  assign bb_shape = base_beat.lane_lo == bb_lo
      && base_beat.lane_hi == LANE_W'((LANE_W + 1)'(bb_lo) + (LANE_W + 1)'(bb_lanes) - 1'b1)
      && base_beat.pos == bb_pos_r && base_beat.last == bb_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bb_job_r        <= '0;
      bb_left_r       <= '0;
      bb_pos_r        <= '0;
      bb_first_r      <= 1'b0;
      bb_first_lane_r <= '0;
      bb_start_r      <= 1'b0;
      bb_busy_r       <= 1'b0;
      bb_held_r       <= 1'b0;
      bb_prev_r       <= '0;
      bb_drop_ok_r    <= 1'b0;
    end else begin
      bb_start_r   <= bases_start;
      bb_busy_r    <= bases_busy;
      bb_held_r    <= base_beat_valid && !base_beat_ready;
      bb_prev_r    <= base_beat;
      bb_drop_ok_r <= !base_beat_valid && (bb_left_r == '0 || ending_r[bb_job_r]);
      if (base_beat_valid && base_beat_ready) begin
        bb_left_r  <= bb_left_r - bb_lanes;
        bb_pos_r   <= bb_pos_r + OFF_POS_W'(bb_lanes);
        bb_first_r <= 1'b0;
      end
      if (job_valid_r && job_ready) begin
        bb_left_r <= '0;
      end
      if (bases_start) begin
        bb_job_r        <= stream_job;
        bb_left_r       <= OFF_COUNT_W'(ctx_r[stream_job].num_bags);
        bb_pos_r        <= '0;
        bb_first_r      <= 1'b1;
        bb_first_lane_r <= ctx_r[stream_job].bases_addr[BEAT_BYTES_W-1:2];
      end
    end
  end

  // Reference of the join: a delta bag of a running job leaves with the base
  // at its own position, which the head beat must hold
  function automatic open_item_t without_base(input open_item_t value);
    open_item_t result;
    result = value;
    result.bag.base = '0;
    return result;
  endfunction

  logic                 based_pass;
  logic                 live_pass;
  logic [OFF_POS_W-1:0] bag_off;
  logic [   LANE_W-1:0] bag_lane;
  logic [OFF_POS_W-1:0] beat_top;
  logic [      BAG_W:0] based_r;

  assign based_pass = based_valid && i_item_ready;
  assign live_pass = based_pass && !based.eoj && based.bag.delta && !ending_r[based.bag.job];
  assign bag_off = OFF_POS_W'(based.bag.bag) - base_beat.pos;
  assign bag_lane = base_beat.lane_lo + LANE_W'(bag_off);
  assign beat_top = base_beat.pos + OFF_POS_W'(base_beat.lane_hi - base_beat.lane_lo);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      based_r <= '0;
    end else if (job_valid_r && job_ready) begin
      based_r <= '0;
    end else if (live_pass) begin
      based_r <= based_r + 1'b1;
    end
  end

  logic join_through;
  logic base_own;
  logic base_kept;
  logic base_end_match;
  logic bases_all;

  assign join_through = (based_pass == (item_valid && item_ready))
      && (!based_valid || item_valid && without_base(based) == without_base(item)
          && (based.eoj || based.bag.delta || based.bag.base == item.bag.base));
  assign base_own = !live_pass || base_beat_valid && !base_beat.uncorrectable
      && based.bag.job == run_job_r && based.bag.bag == based_r[BAG_W-1:0]
      && OFF_POS_W'(based.bag.bag) >= base_beat.pos && OFF_POS_W'(based.bag.bag) <= beat_top
      && based.bag.base == base_beat.data[bag_lane*32+:32];
  assign base_kept = !(base_beat_valid && base_beat_ready) || ending_r[bb_job_r]
      || live_pass && OFF_POS_W'(based.bag.bag) == beat_top;
  assign base_end_match = !base_end.valid || base_beat_valid && base_beat.uncorrectable
      && base_end.reason == ERR_CSR_ECC && base_end.job == run_job_r && !ending_r[run_job_r]
      && base_end.pos == POS_W'(base_beat.pos) && 32'(based_r) <= 32'(base_end.pos)
      && item.bag.bag == base_beat.pos[BAG_W-1:0];
  assign bases_all = !eoj_push || !ctx_r[run_job_r].delta || ending
      || based_r == (BAG_W + 1)'(ctx_r[run_job_r].num_bags) && bb_left_r == '0;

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

      // The bases stream is cut at its beats and busy flag and keeps to what
      // nh_csr_stream sends
      m_base_rise : assume (!bases_busy || bb_busy_r || bb_start_r);
      m_base_start : assume (!bb_start_r || bases_busy);
      m_base_fall : assume (bases_busy || !bb_busy_r || bb_drop_ok_r);
      m_base_beat : assume (!base_beat_valid || bases_busy && bb_left_r != '0 && bb_shape);
      m_base_held : assume (!bb_held_r || base_beat_valid && base_beat == bb_prev_r);
    end
  end

  always_comb begin
    if (i_rst_n && !first_cycle_r) begin
      h_idle :
      assert (u_dut.state_r != OPEN_IDLE && u_dut.state_r != OPEN_EOJ
          || !stream_busy_r && !beat_valid_r && !u_dut.bag_valid_r);
      h_job : assert (u_dut.state_r == OPEN_IDLE || u_dut.job_r == run_job_r && !eoj_seen_r);
      h_end_seen : assert (!end_seen_r || ending || u_dut.state_r == OPEN_IDLE);
      h_drain : assert (u_dut.state_r != OPEN_DRAIN || ending || stream_busy_r || stream_done_r);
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
      h_base_idle :
      assert (u_dut.state_r != OPEN_IDLE && u_dut.state_r != OPEN_EOJ
          || !bases_busy && !base_beat_valid);
      h_base_job :
      assert (!bases_busy || bb_job_r == run_job_r && u_bases.job_r == run_job_r
          && ctx_r[run_job_r].delta && bb_first_r == (bb_pos_r == '0)
          && bb_first_lane_r == ctx_r[run_job_r].bases_addr[BEAT_BYTES_W-1:2]
          && {1'b0, bb_pos_r} + {1'b0, bb_left_r} == (OFF_COUNT_W + 1)'(ctx_r[run_job_r].num_bags));
      h_base_walk :
      assert (!bases_busy || ending || u_bases.next_bag_r == based_r[BAG_W-1:0]
          && (base_beat_valid ? OFF_POS_W'(based_r) >= base_beat.pos
              && OFF_POS_W'(based_r) <= beat_top
              && u_bases.lane_started_r == (OFF_POS_W'(based_r) != base_beat.pos)
              && (!u_bases.lane_started_r || u_bases.lane_r
                  == base_beat.lane_lo + LANE_W'(OFF_POS_W'(based_r) - base_beat.pos))
            : OFF_POS_W'(based_r) == bb_pos_r && !u_bases.lane_started_r));
      h_base_int32 : assert (!u_bases.idx64_r);
      h_forward : assert (ctx_update == '0);
      h_base_clean :
      assert (!u_bases.lane_started_r || base_beat_valid && !base_beat.uncorrectable);
      h_base_done :
      assert (u_dut.state_r == OPEN_IDLE || !ctx_r[run_job_r].delta || ending || bases_busy
          || 32'(based_r) == 32'(ctx_r[run_job_r].num_bags) && bb_left_r == '0);
      h_base_bags :
      assert (u_dut.state_r == OPEN_IDLE || !ctx_r[run_job_r].delta || ending
          || 32'(bags_r) == 32'(based_r) + 32'(u_dut.out_valid_r && !u_dut.out_r.eoj));
      h_out_bag :
      assert (!u_dut.out_valid_r || u_dut.out_r.eoj || u_dut.state_r != OPEN_IDLE
          && u_dut.out_r.bag.job == run_job_r && u_dut.out_r.bag.delta == ctx_r[run_job_r].delta
          && !u_dut.out_r.bag.update
          && (!ctx_r[run_job_r].delta || ending
              || u_dut.out_r.bag.bag == based_r[BAG_W-1:0]));
      a_join_through : assert (join_through);
      a_base_own : assert (base_own);
      a_base_kept : assert (base_kept);
      a_base_end : assert (base_end_match);
      a_bases_all : assert (bases_all);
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
    c_base_ecc : cover (i_rst_n && base_end.valid && based_r > 1);
    c_base_lane : cover (i_rst_n && live_pass && base_beat.pos != '0 && bag_off != '0);
    c_bases_all : cover (i_rst_n && eoj_push && !ending && ctx_r[run_job_r].delta && based_r > 2);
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

  // What the proof assumes of the cut bases stream, checked against the real one
  m_base_rise :
  assume property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      !bases_busy ##1 bases_busy |-> $past(bases_start))
  else $error("nh_fv_open: bases stream busy without a start");

  m_base_start :
  assume property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      bases_start |=> bases_busy)
  else $error("nh_fv_open: bases stream not busy after its start");

  m_base_fall :
  assume property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      bases_busy ##1 !bases_busy |-> $past(
      !base_beat_valid && (bb_left_r == '0 || ending_r[bb_job_r])
  ))
  else $error("nh_fv_open: bases stream idle with bases still to send");

  m_base_beat :
  assume property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      base_beat_valid |-> bases_busy && bb_left_r != '0 && bb_shape)
  else $error("nh_fv_open: base beat at position %0d, lanes %0d to %0d, expected %0d from lane %0d",
              base_beat.pos, base_beat.lane_lo, base_beat.lane_hi, bb_pos_r, bb_lo);

  m_base_held :
  assume property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      base_beat_valid && !base_beat_ready |=> base_beat_valid && $stable(
      base_beat
  ))
  else $error("nh_fv_open: base beat changed before it was used up");

  a_join_through :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen) join_through)
  else $error("nh_fv_open: the window got another item than the opener sent");

  // Each delta bag takes the base at its own position, bags in order
  a_base_own :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      live_pass |-> base_beat_valid && !base_beat.uncorrectable && based.bag.job == run_job_r
      && based.bag.bag == based_r[BAG_W-1:0] && OFF_POS_W'(based.bag.bag) >= base_beat.pos
      && OFF_POS_W'(based.bag.bag) <= beat_top
      && based.bag.base == base_beat.data[bag_lane*32+:32])
  else $error("nh_fv_open: bag %0d left with base %0h, not its own", based.bag.bag,
              based.bag.base);

  // A base beat goes only once its last base is taken, or with its job ending
  a_base_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      base_beat_valid && base_beat_ready |-> ending_r[bb_job_r]
      || live_pass && OFF_POS_W'(based.bag.bag) == beat_top)
  else $error("nh_fv_open: base beat at position %0d dropped with bases unused", base_beat.pos);

  // k <= p: an uncorrectable base word ends the job at its first position
  a_base_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      base_end.valid |-> base_beat_valid && base_beat.uncorrectable
      && base_end.reason == ERR_CSR_ECC && base_end.job == run_job_r && !ending_r[run_job_r]
      && base_end.pos == POS_W'(base_beat.pos) && 32'(based_r) <= 32'(base_end.pos)
      && item.bag.bag == base_beat.pos[BAG_W-1:0])
  else $error("nh_fv_open: base word end at %0d after %0d bags", base_end.pos, based_r);

  a_bases_all :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      eoj_push && ctx_r[run_job_r].delta && !ending |-> based_r
      == (BAG_W + 1)'(ctx_r[run_job_r].num_bags) && bb_left_r == '0)
  else $error("nh_fv_open: delta job of slot %0d ended with %0d of %0d bases taken", run_job_r,
              based_r, ctx_r[run_job_r].num_bags);
`endif

endmodule
