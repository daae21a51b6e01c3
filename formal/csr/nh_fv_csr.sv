// Formal harness for the nh_csr bag window (nh_csr_window with its token
// stage) at SLOTS slots: token order and framing per bag, the beat each token
// reads, the slot hand-over and the ring release, and for delta bags the base
// each bag carries into the row numbers of its tokens.
module nh_fv_csr
  import nh_pkg::*;
  import nh_csr_pkg::*;
#(
    parameter int SLOTS = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // Opener
    input logic       i_item_offer,
    input open_item_t i_item_raw,

    // Job state from the rest of nh_csr
    input logic        [NUM_JOB_SLOTS-1:0] i_end_set,
    input err_reason_e [NUM_JOB_SLOTS-1:0] i_end_reason,
    input logic        [NUM_JOB_SLOTS-1:0] i_quiet_offer,

    // Control memory
    input logic              i_take_offer,
    input logic              i_land_offer,
    input logic [CODE_W-1:0] i_land_code,

    input logic i_token_ready
);

  localparam int SLOT_W = $clog2(SLOTS);
  localparam int KINDS = 2;
  localparam int MEM_DEPTH = 4;
  localparam int MEM_W = $clog2(MEM_DEPTH);
  localparam int PICK_DEPTH = 8;
  localparam int PICK_W = $clog2(PICK_DEPTH);
  // Addresses and positions below 2^8 still cross 4 KiB pages and keep the
  // adders small for the solver
  localparam int SMALL_W = 8;

  typedef struct packed {
    read_kind_e kind;
    logic [JOB_SLOT_W-1:0] job;
    logic [WINDOW_W-1:0] win;
    logic [OFF_ENTRY_W-1:0] entry;
    logic [BURST_W-1:0] beats;
    logic [BEAT_ADDR_W-1:0] addr;
  } burst_t;

  // Opener: one item register, filled only with items the opener could send
  logic                                      item_valid_r;
  open_item_t                                item_r;
  logic                                      item_ready;
  logic                                      item_take;
  logic                                      item_open;
  logic                                      item_load;
  logic                                      item_legal;
  open_item_t                                item_new;
  logic       [NUM_JOB_SLOTS-1:0]            eoj_sent_r;
  logic       [NUM_JOB_SLOTS-1:0]            eoj_sent_now;
  logic       [NUM_JOB_SLOTS-1:0][BAG_W-1:0] bag_next_r;
  logic       [NUM_JOB_SLOTS-1:0][BAG_W-1:0] bag_next_now;
  logic       [NUM_JOB_SLOTS-1:0]            ending_r;
  logic       [NUM_JOB_SLOTS-1:0]            job_quiet;

  // Window outputs
  logic                                      req_valid;
  read_req_t                                 req;
  logic                                      land_valid;
  land_t                                     land;
  logic                                      token_valid;
  token_t                                    token;
  logic                                      bag_closed;
  logic       [   JOB_SLOT_W-1:0]            bag_closed_job;
  logic                                      eoj;
  logic       [   JOB_SLOT_W-1:0]            eoj_job;
  end_req_t                                  end_req;
  logic       [              1:0]            ecc_single;
  logic       [              1:0]            ecc_double;
  logic                                      req_take;
  logic       [              1:0]            short_use_valid;
  logic       [1:0][SHORT_ENTRY_W-1:0]       short_use_entry;
  freed_t                                    freed;

  nh_csr_window #(
      .WINDOW_SLOTS(SLOTS),
      .WINDOW_W    (SLOT_W)
  ) u_dut (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_ending        (ending_r),
      .i_end_reason    (i_end_reason),
      .i_job_quiet     (job_quiet),
      .i_item_valid    (item_valid_r),
      .o_item_ready    (item_ready),
      .i_item          (item_r),
      .o_req_valid     (req_valid),
      .i_req_take      (req_take),
      .o_req           (req),
      .i_land_valid    (land_valid),
      .i_land          (land),
      .i_short_landed   ('0),
      .i_short_fail     ('0),
      .i_short_timeout  ('0),
      .i_short_used     ('0),
      .o_short_use_valid(short_use_valid),
      .o_short_use_entry(short_use_entry),
      .o_freed          (freed),
      .o_token_valid   (token_valid),
      .i_token_ready   (i_token_ready),
      .o_token         (token),
      .o_bag_closed    (bag_closed),
      .o_bag_closed_job(bag_closed_job),
      .o_eoj           (eoj),
      .o_eoj_job       (eoj_job),
      .o_end           (end_req),
      .o_ecc_single    (ecc_single),
      .o_ecc_double    (ecc_double)
  );

  logic unused_outputs;
  assign unused_outputs = ^{bag_closed, bag_closed_job, end_req, ecc_single, ecc_double,
                            short_use_valid, short_use_entry, freed};

  // Legal items. A job sends bags numbered from 0, then its end, and nothing
  // more until the window has let that end go. Bags hold up to 3 indices, and
  // their beat counts follow from the lane and length as the opener works
  // them out.
  assign item_take = item_valid_r && item_ready;

  // A bag of a job that is ending is taken and dropped, and opens no slot
  assign item_open = item_take && !item_r.eoj && !ending_r[item_r.bag.job];

  always_comb begin
    for (int job = 0; job < NUM_JOB_SLOTS; job++) begin
      eoj_sent_now[job] = eoj_sent_r[job]
          || (item_take && item_r.eoj && item_r.bag.job == JOB_SLOT_W'(job));
      bag_next_now[job] = bag_next_r[job]
          + BAG_W'(item_take && !item_r.eoj && item_r.bag.job == JOB_SLOT_W'(job));
    end
  end

  always_comb begin
    logic [IDX_LANE_W:0] idx_span;
    logic [LANE_W:0] wgt_span;
    logic [2:0] lanes_log;
    item_new = '0;
    item_new.eoj = i_item_raw.eoj;
    item_new.bag.job = i_item_raw.bag.job;
    if (!i_item_raw.eoj) begin
      item_new.bag.bag = bag_next_now[i_item_raw.bag.job];
      item_new.bag.len = BAG_LEN_W'(i_item_raw.bag.len[1:0]);
      item_new.bag.pos = POS_W'(i_item_raw.bag.pos[SMALL_W-1:0]);
      item_new.bag.idx64 = i_item_raw.bag.idx64;
      item_new.bag.delta = i_item_raw.bag.delta;
      item_new.bag.code_w = (i_item_raw.bag.delta && i_item_raw.bag.code_w != CODE_INVALID)
          ? i_item_raw.bag.code_w : CODE_8;
      item_new.bag.base = i_item_raw.bag.base;
      item_new.bag.wsum = i_item_raw.bag.wsum;
      item_new.bag.idx_addr = BEAT_ADDR_W'(i_item_raw.bag.idx_addr[SMALL_W-1:0]);
      lanes_log = 3'(BEAT_BYTES_W) -
          3'(index_size_log(item_new.bag.idx64, item_new.bag.delta, item_new.bag.code_w));
      item_new.bag.idx_lane = i_item_raw.bag.idx_lane
          & IDX_LANE_W'((6'd1 << lanes_log) - 1'b1);
      item_new.bag.wgt_addr = BEAT_ADDR_W'(i_item_raw.bag.wgt_addr[SMALL_W-1:0]);
      item_new.bag.wgt_lane = i_item_raw.bag.wgt_lane;
      idx_span = (IDX_LANE_W + 1)'(item_new.bag.idx_lane) + (IDX_LANE_W + 1)'(item_new.bag.len)
          - 1'b1;
      wgt_span = (LANE_W + 1)'(item_new.bag.wgt_lane) + (LANE_W + 1)'(item_new.bag.len) - 1'b1;
      if (item_new.bag.len != '0) begin
        item_new.bag.idx_beats = BEATS_W'(idx_span >> lanes_log) + 1'b1;
        if (item_new.bag.wsum) begin
          item_new.bag.wgt_beats = BEATS_W'(wgt_span >> 3) + 1'b1;
        end
      end
    end
  end

  assign item_legal = !eoj_sent_now[i_item_raw.bag.job];
  assign item_load  = i_item_offer && item_legal && (!item_valid_r || item_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      item_valid_r <= 1'b0;
      item_r       <= '0;
      eoj_sent_r   <= '0;
      bag_next_r   <= '0;
      ending_r     <= '0;
    end else begin
      if (item_load) begin
        item_valid_r <= 1'b1;
        item_r       <= item_new;
      end else if (item_take) begin
        item_valid_r <= 1'b0;
      end
      for (int job = 0; job < NUM_JOB_SLOTS; job++) begin
        logic eoj_here;
        eoj_here = eoj && eoj_job == JOB_SLOT_W'(job);
        eoj_sent_r[job] <= eoj_sent_now[job] && !eoj_here;
        bag_next_r[job] <= (item_take && item_r.eoj && item_r.bag.job == JOB_SLOT_W'(job))
            ? '0 : bag_next_now[job];
        ending_r[job] <= i_end_set[job] || (ending_r[job] && !eoj_here);
      end
    end
  end

  // Control memory: bursts land in the order taken, one beat a cycle at most
  burst_t [    MEM_DEPTH-1:0]          mem_r;
  logic   [        MEM_W-1:0]          mem_head_r;
  logic   [          MEM_W:0]          mem_count_r;
  logic   [      BURST_W-1:0]          beat_r;
  burst_t                              mem_head;
  logic   [NUM_JOB_SLOTS-1:0][MEM_W:0] mem_job_count;
  logic   [        SLOTS-1:0][MEM_W:0] mem_win_count;

  assign req_take   = i_take_offer && req_valid && int'(mem_count_r) < MEM_DEPTH;
  assign mem_head   = mem_r[mem_head_r];
  assign land_valid = i_rst_n && i_land_offer && mem_count_r != '0;

  always_comb begin
    land = '0;
    land.kind = mem_head.kind;
    land.job = mem_head.job;
    land.win = mem_head.win;
    land.entry = mem_head.entry + OFF_ENTRY_W'(beat_r);
    land.last = beat_r == mem_head.beats - 1'b1;
    land.code = CODE_W'(i_land_code);
  end

  always_comb begin
    mem_job_count = '0;
    mem_win_count = '0;
    for (int entry = 0; entry < MEM_DEPTH; entry++) begin
      if ({1'b0, MEM_W'(MEM_W'(entry) - mem_head_r)} < mem_count_r) begin
        mem_job_count[mem_r[entry].job] = mem_job_count[mem_r[entry].job] + 1'b1;
        mem_win_count[SLOT_W'(mem_r[entry].win)] = mem_win_count[SLOT_W'(mem_r[entry].win)] + 1'b1;
      end
    end
  end

  // nh_csr calls a job quiet only with none of its reads outstanding
  always_comb begin
    for (int job = 0; job < NUM_JOB_SLOTS; job++) begin
      job_quiet[job] = i_quiet_offer[job] && mem_job_count[job] == '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mem_head_r  <= '0;
      mem_count_r <= '0;
      beat_r      <= '0;
    end else begin
      logic pop;
      pop = land_valid && land.last;
      mem_head_r  <= mem_head_r + MEM_W'(pop);
      mem_count_r <= mem_count_r + (MEM_W + 1)'(req_take) - (MEM_W + 1)'(pop);
      if (land_valid) begin
        beat_r <= pop ? '0 : beat_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (req_take) begin
      mem_r[mem_head_r+MEM_W'(mem_count_r)] <= '{
          kind: req.kind,
          job: req.job,
          win: req.win,
          entry: req.entry,
          beats: req.beats,
          addr: req.addr
      };
    end
  end

  // Beat address held by each ring entry, as landed
  logic [SLOTS-1:0][KINDS-1:0][SLOT_BEATS-1:0][BEAT_ADDR_W-1:0] entry_addr_r;

  always_ff @(posedge i_clk) begin
    if (land_valid) begin
      entry_addr_r[SLOT_W'(land.win)][land.kind==KIND_WEIGHT][land.entry[SLOT_ENTRY_W-1:0]] <=
          mem_head.addr + BEAT_ADDR_W'(beat_r);
    end
  end

  // Bags in each slot and the tokens picked from the head bag
  logic  [SLOT_W-1:0]                   seq_r;
  bag_t  [ SLOTS-1:0][             1:0] rec_r;
  logic  [ SLOTS-1:0][             1:0] rec_count_r;
  logic  [ SLOTS-1:0][   BAG_LEN_W-1:0] done_r;
  logic                                 pick_valid;
  pick_t                                pick;
  logic  [ SLOTS-1:0]                   hit_row;
  logic  [ SLOTS-1:0]                   hit_poison;
  logic  [ SLOTS-1:0]                   hit_last;
  bag_t  [ SLOTS-1:0]                   head;
  logic  [ SLOTS-1:0][ BEAT_ADDR_W-1:0] idx_beat;
  logic  [ SLOTS-1:0][  IDX_LANE_W-1:0] idx_lane;
  logic  [ SLOTS-1:0][ BEAT_ADDR_W-1:0] wgt_beat;
  logic  [ SLOTS-1:0][      LANE_W-1:0] wgt_lane;
  logic  [ SLOTS-1:0][SLOT_ENTRY_W-1:0] idx_entry;
  logic  [ SLOTS-1:0][SLOT_ENTRY_W-1:0] wgt_entry;
  logic  [ SLOTS-1:0]                   rec_job_hit;

  assign pick_valid = u_dut.pick_eoj || u_dut.pick_poison || u_dut.pick_row;
  assign pick = u_dut.pick;

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    logic [IDX_LANE_W+BAG_LEN_W-1:0] idx_at;
    logic [    LANE_W+BAG_LEN_W-1:0] wgt_at;
    logic [                     2:0] lanes_log;

    assign head[slot] = rec_r[slot][0];
    assign hit_row[slot] = u_dut.pick_row && u_dut.pick_slot == SLOT_W'(slot);
    assign hit_poison[slot] = u_dut.pick_poison && u_dut.close_slot == SLOT_W'(slot);
    assign hit_last[slot] = (hit_row[slot] || hit_poison[slot]) && pick.token.last;

    // CSR position of the next token, as a beat of the ring and a lane in it
    assign lanes_log = 3'(BEAT_BYTES_W) - 3'(index_size_log(
        head[slot].idx64, head[slot].delta, head[slot].code_w
    ));
    assign idx_at = (IDX_LANE_W + BAG_LEN_W)'(head[slot].idx_lane)
        + (IDX_LANE_W + BAG_LEN_W)'(done_r[slot]);
    assign wgt_at = (LANE_W + BAG_LEN_W)'(head[slot].wgt_lane) + (LANE_W + BAG_LEN_W)'(done_r[slot]);
    assign idx_beat[slot] = head[slot].idx_addr + BEAT_ADDR_W'(idx_at >> lanes_log);
    assign idx_lane[slot] = IDX_LANE_W'(idx_at) & IDX_LANE_W'((6'd1 << lanes_log) - 1'b1);
    assign wgt_beat[slot] = head[slot].wgt_addr + BEAT_ADDR_W'(wgt_at >> 3);
    assign wgt_lane[slot] = LANE_W'(wgt_at[2:0]);
    assign idx_entry[slot] = u_dut.read_ptr_r[0][slot];
    assign wgt_entry[slot] = u_dut.read_ptr_r[1][slot];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        rec_count_r[slot] <= '0;
        done_r[slot] <= '0;
      end else begin
        logic [1:0] count;
        count = rec_count_r[slot];
        if (hit_last[slot]) begin
          rec_r[slot][0] <= rec_r[slot][1];
          count = count - 1'b1;
          done_r[slot] <= '0;
        end else if (hit_row[slot]) begin
          done_r[slot] <= done_r[slot] + 1'b1;
        end
        if (item_open && seq_r == SLOT_W'(slot)) begin
          rec_r[slot][count[0]] <= item_r.bag;
          count = count + 1'b1;
        end
        rec_count_r[slot] <= count;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seq_r <= '0;
    end else if (item_open) begin
      seq_r <= seq_r + 1'b1;
    end
  end

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      rec_job_hit[slot] = (rec_count_r[slot] != '0 && rec_r[slot][0].job == eoj_job)
          || (rec_count_r[slot] == 2'd2 && rec_r[slot][1].job == eoj_job);
    end
  end

  // Tokens picked and not yet out, in order
  token_t [PICK_DEPTH-1:0] picked_r;
  logic   [    PICK_W-1:0] picked_head_r;
  logic   [      PICK_W:0] picked_count_r;
  token_t                  picked_head;
  logic                    token_fire;

  assign token_fire  = token_valid && i_token_ready;
  assign picked_head = picked_r[picked_head_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      picked_head_r  <= '0;
      picked_count_r <= '0;
    end else begin
      picked_head_r  <= picked_head_r + PICK_W'(token_fire);
      picked_count_r <= picked_count_r + (PICK_W + 1)'(pick_valid) - (PICK_W + 1)'(token_fire);
    end
  end

  always_ff @(posedge i_clk) begin
    if (pick_valid) begin
      picked_r[picked_head_r+PICK_W'(picked_count_r)] <= pick.token;
    end
  end

  // The base of each picked token's bag, from the harness record of its slot,
  // and the running row number of each slot. A delta token in the decode
  // stage is the one after the tokens that wait in the token queue.
  logic   [PICK_DEPTH-1:0][ROW_NUM_W-1:0] picked_base_r;
  logic   [     SLOTS-1:0][ROW_NUM_W-1:0] row_r;
  logic                                   decode_valid;
  token_t                                 decode_in;
  logic   [    PICK_W-1:0]                decode_at;
  logic   [ ROW_NUM_W-1:0]                row_expected;

  assign decode_valid = u_dut.u_token.u_decode.valid_r && u_dut.u_token.u_decode.decode_r;
  assign decode_in = u_dut.u_token.u_decode.token_r;
  assign decode_at = picked_head_r + PICK_W'(u_dut.u_token.token_count);
  assign row_expected = (decode_in.first ? picked_base_r[decode_at]
                                         : row_r[SLOT_W'(decode_in.win_slot)])
      + decode_in.index[ROW_NUM_W-1:0];

  always_ff @(posedge i_clk) begin
    if (pick_valid) begin
      picked_base_r[picked_head_r+PICK_W'(picked_count_r)] <= head[SLOT_W'(pick.token.win_slot)].base;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_r <= '0;
    end else if (decode_valid) begin
      row_r[SLOT_W'(decode_in.win_slot)] <= row_expected;
    end
  end

  // A row token may turn into a poisoned one on an uncorrectable word
  function automatic logic token_match(input token_t seen, input token_t wanted);
    return seen.job_slot == wanted.job_slot && seen.win_slot == wanted.win_slot
        && seen.bag == wanted.bag && seen.first == wanted.first && seen.last == wanted.last
        && seen.eoj == wanted.eoj && (seen.poison || !wanted.poison)
        && (seen.no_row || !wanted.no_row);
  endfunction

`ifdef FORMAL
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  always_comb begin
    if (first_r) begin
      m_reset_first : assume (!i_rst_n);
    end
  end

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_check
    always_comb begin
      if (i_rst_n) begin
        // Tokens of a bag in CSR order, framed by first and last, and a slot
        // handed to its next bag only at the last token
        if (hit_row[slot] || hit_poison[slot]) begin
          a_pick_bag :
          assert (rec_count_r[slot] != '0 && pick.token.job_slot == head[slot].job
              && pick.token.bag == head[slot].bag && pick.token.win_slot == WINDOW_W'(slot)
              && pick.token.first == (done_r[slot] == '0) && !pick.token.eoj);
        end
        if (hit_row[slot]) begin
          a_pick_row :
          assert (pick.token.last == (done_r[slot] + 1'b1 >= head[slot].len)
              && pick.token.no_row == (head[slot].len == '0) && !pick.token.poison
              && pick.pos == head[slot].pos + POS_W'(done_r[slot]));
        end
        if (hit_row[slot] && head[slot].len != '0) begin
          a_pick_index :
          assert (entry_addr_r[slot][0][idx_entry[slot]] == idx_beat[slot]
              && u_dut.idx_lane_r[slot] == idx_lane[slot] && pick.idx_lane == idx_lane[slot]
              && pick.read_idx && pick.read_wgt == head[slot].wsum);
        end
        if (hit_row[slot]) begin
          a_pick_base :
          assert (pick.delta == head[slot].delta && (!head[slot].delta
              || pick.code_w == head[slot].code_w && pick.base == head[slot].base));
        end
        if (hit_row[slot] && head[slot].len != '0 && head[slot].wsum) begin
          a_pick_weight :
          assert (entry_addr_r[slot][1][wgt_entry[slot]] == wgt_beat[slot]
              && pick.wgt_lane == wgt_lane[slot]);
        end
        if (hit_poison[slot]) begin
          a_pick_poison :
          assert (pick.token.last && pick.token.poison && pick.token.no_row
              && ending_r[head[slot].job]);
        end

        // A slot without bags holds no ring entry and no read
        if (rec_count_r[slot] == '0 && !u_dut.drain_r[slot]) begin
          a_ring_free :
          assert (u_dut.used_r[0][slot] == '0 && u_dut.used_r[1][slot] == '0
              && u_dut.landed_r[0][slot] == '0 && u_dut.landed_r[1][slot] == '0
              && u_dut.outstanding_r[slot] == '0 && mem_win_count[slot] == '0);
        end
      end
    end
  end

  always_comb begin
    if (i_rst_n) begin
      // A job ends after its last bag has closed and its end was sent
      if (eoj) begin
        a_eoj_last : assert (rec_job_hit == '0 && eoj_sent_r[eoj_job] && pick.token.eoj);
      end

      // A delta token's row is its bag's base plus the codes of the bag so far
      if (decode_valid) begin
        a_decode_row :
        assert (int'(u_dut.u_token.token_count) < int'(picked_count_r)
            && u_dut.u_token.u_decode.o_token.index == INDEX_W'(row_expected)
            && picked_r[decode_at].bag == decode_in.bag
            && picked_r[decode_at].win_slot == decode_in.win_slot);
      end

      // Tokens leave in the order picked
      a_inflight : assert (int'(picked_count_r) <= 6);
      if (token_fire) begin
        a_token_order : assert (picked_count_r != '0 && token_match(token, picked_head));
      end
    end
  end

  always_comb begin
    c_two_bags : cover (i_rst_n && hit_last[0] && hit_row[0] && done_r[0] == 16'd2 && head[0].wsum);
    c_poison : cover (i_rst_n && hit_poison[1] && rec_count_r[1] == 2'd2);
    c_eoj_after_poison : cover (i_rst_n && eoj && u_dut.drain_r != '0);
    c_delta_second : cover (i_rst_n && decode_valid && !decode_in.first);
    c_delta_two_bags : cover (i_rst_n && decode_valid && decode_in.first
        && row_r[SLOT_W'(decode_in.win_slot)] != '0);
  end
`else
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_check
    a_pick_bag :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        hit_row[slot] || hit_poison[slot] |-> rec_count_r[slot] != '0
        && pick.token.job_slot == head[slot].job && pick.token.bag == head[slot].bag
        && pick.token.win_slot == WINDOW_W'(slot) && pick.token.first == (done_r[slot] == '0)
        && !pick.token.eoj)
    else $error("nh_fv_csr: slot %0d token of bag %0d out of turn", slot, pick.token.bag);

    a_pick_row :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        hit_row[slot] |-> pick.token.last == (done_r[slot] + 1'b1 >= head[slot].len)
        && pick.token.no_row == (head[slot].len == '0) && !pick.token.poison
        && pick.pos == head[slot].pos + POS_W'(done_r[slot]))
    else
      $error(
          "nh_fv_csr: slot %0d token at position %0d, expected %0d",
          slot,
          pick.pos,
          head[slot].pos + POS_W'(done_r[slot])
      );

    a_pick_index :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        hit_row[slot] && head[slot].len != '0 |->
        entry_addr_r[slot][0][idx_entry[slot]] == idx_beat[slot]
        && u_dut.idx_lane_r[slot] == idx_lane[slot] && pick.idx_lane == idx_lane[slot]
        && pick.read_idx && pick.read_wgt == head[slot].wsum)
    else $error("nh_fv_csr: slot %0d read the wrong index beat or lane", slot);

    a_pick_base :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        hit_row[slot] |-> pick.delta == head[slot].delta && (!head[slot].delta
        || pick.code_w == head[slot].code_w && pick.base == head[slot].base))
    else $error("nh_fv_csr: slot %0d token of bag %0d picked with another bag's base", slot,
                pick.token.bag);

    a_pick_weight :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        hit_row[slot] && head[slot].len != '0 && head[slot].wsum |->
        entry_addr_r[slot][1][wgt_entry[slot]] == wgt_beat[slot]
        && pick.wgt_lane == wgt_lane[slot])
    else $error("nh_fv_csr: slot %0d read the wrong weight beat or lane", slot);

    a_pick_poison :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        hit_poison[slot] |-> pick.token.last && pick.token.poison && pick.token.no_row
        && ending_r[head[slot].job])
    else $error("nh_fv_csr: slot %0d closed early without its job ending", slot);

    a_ring_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        rec_count_r[slot] == '0 && !u_dut.drain_r[slot] |-> u_dut.used_r[0][slot] == '0
        && u_dut.used_r[1][slot] == '0 && u_dut.landed_r[0][slot] == '0
        && u_dut.landed_r[1][slot] == '0 && u_dut.outstanding_r[slot] == '0
        && mem_win_count[slot] == '0)
    else $error("nh_fv_csr: slot %0d without bags still holds ring entries or reads", slot);
  end

  a_eoj_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      eoj |-> rec_job_hit == '0 && eoj_sent_r[eoj_job] && pick.token.eoj)
  else $error("nh_fv_csr: job %0d ended with a bag still open", eoj_job);

  a_decode_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      decode_valid |-> int'(u_dut.u_token.token_count) < int'(picked_count_r)
      && u_dut.u_token.u_decode.o_token.index == INDEX_W'(row_expected)
      && picked_r[decode_at].bag == decode_in.bag
      && picked_r[decode_at].win_slot == decode_in.win_slot)
  else $error("nh_fv_csr: delta token of bag %0d got row %0h, expected %0h", decode_in.bag,
              u_dut.u_token.u_decode.o_token.index, row_expected);

  a_inflight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(picked_count_r) <= 6)
  else $error("nh_fv_csr: %0d tokens in flight", picked_count_r);

  a_token_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      token_fire |-> picked_count_r != '0 && token_match(
      token, picked_head
  ))
  else $error("nh_fv_csr: token of bag %0d left out of order", token.bag);
`endif

endmodule
