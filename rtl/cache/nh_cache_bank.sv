// One cache bank: 256 sets of 8 ways, a tag and LRU pipeline of read, decode,
// decide (nh_cache_decide) and write (nh_cache_write), and the hit side with
// the data RAM (nh_cache_hit).
// Tags are read three cycles before they are decided on, so the decide stage
// takes the newest of the last four decisions to the same set in place of the
// RAM words. A lookup that cannot proceed goes around again through the replay
// FIFO instead of stalling the pipeline, so error-fill tag updates always get in.
// Prefetch hints take only the cycles in which nothing else enters the bank.
module nh_cache_bank
  import nh_pkg::*;
  import nh_secded_pkg::*;
  import nh_cache_pkg::*;
#(
    parameter int BANK = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    // Sector requests
    input  logic        i_req_valid,
    output logic        o_req_ready,
    input  sector_req_t i_req,

    // Prefetch hints, the reserve check of the MSHRs, and the outcomes
    input  logic          i_hint_valid,
    output logic          o_hint_ready,
    input  hint_req_t     i_hint,
    output logic          o_hint_deciding,
    input  logic          i_hint_room,
    output logic          o_hint_outcome_valid,
    output hint_outcome_t o_hint_outcome,

    // Hit data
    output logic       o_hit_valid,
    input  logic       i_hit_ready,
    output rob_write_t o_hit,

    // Reset and invalidate walks
    input  logic     i_inv_start,
    input  inv_req_t i_inv,
    output logic     o_inv_done,
    output logic     o_init_done,

    // MSHR allocation, merge and error-fill tag updates
    input  logic                            i_alloc_ok,
    input  logic        [       MSHR_W-1:0] i_alloc_idx,
    output logic                            o_alloc_take,
    output logic                            o_alloc_valid,
    output mshr_alloc_t                     o_alloc,
    output logic                            o_merge_valid,
    output mshr_merge_t                     o_merge,
    input  logic                            i_merge_ok,
    input  logic                            i_tagop_valid,
    output logic                            o_tagop_ready,
    input  tag_op_t                         i_tagop,
    output logic                            o_tagop_done,
    output logic        [       MSHR_W-1:0] o_tagop_done_mshr,
    output logic                            o_refetch_ahead,
    output logic        [SECTOR_ADDR_W-1:0] o_refetch_ahead_sector,

    // Fill writes from the two read ports, and fills landed in the data RAM
    input  logic        [NUM_READ_PORTS-1:0]             i_fill_valid,
    output logic        [NUM_READ_PORTS-1:0]             o_fill_ready,
    input  fill_write_t [NUM_READ_PORTS-1:0]             i_fill,
    output logic        [        HALVES-1:0]             o_landed_valid,
    output logic        [        HALVES-1:0][MSHR_W-1:0] o_landed_mshr,

    // Demand lookup outcome for the hit and miss counters
    output lookup_count_t o_lookup_count,

    // Errors and ECC
    output logic                         o_err_valid,
    input  logic                         i_err_ready,
    output err_event_t                   o_err_event,
    output logic       [            2:0] o_ecc_single,
    output logic       [            2:0] o_ecc_double,
    output logic                         o_tag_we,
    input  logic       [  TAG_RAM_W-1:0] i_tag_flip,
    output logic                         o_lru_we,
    input  logic       [ LRU_CODE_W-1:0] i_lru_flip,
    output logic                         o_data_we,
    input  logic       [DATA_CODE_W-1:0] i_data_flip
);

  localparam int REPLAY_DEPTH = 16;
  localparam int REPLAY_GATE = 8;
  localparam int EVENT_DEPTH = 8;
  localparam int LOOKUP_STAGES = 4;

  // ---------------------------------------------------------------------------
  // Reset walk: every tag word invalid, every LRU word the reset order

  logic                  init_active_r;
  logic [BANK_SET_W-1:0] init_set_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_active_r <= 1'b1;
      init_set_r <= '0;
    end else if (init_active_r) begin
      init_set_r <= init_set_r + 1'b1;
      if (init_set_r == '1) begin
        init_active_r <= 1'b0;
      end
    end
  end

  assign o_init_done = !init_active_r;

  // ---------------------------------------------------------------------------
  // Invalidate walk, one set a cycle when it wins the input

  logic                      inv_active_r;
  logic     [BANK_SET_W-1:0] inv_set_r;
  inv_req_t                  inv_req_r;
  logic                      take_inv;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inv_active_r <= 1'b0;
      inv_set_r <= '0;
    end else if (i_inv_start) begin
      inv_active_r <= 1'b1;
      inv_set_r <= '0;
    end else if (take_inv) begin
      inv_set_r <= inv_set_r + 1'b1;
      if (inv_set_r == '1) begin
        inv_active_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_inv_start) begin
      inv_req_r <= i_inv;
    end
  end

  // ---------------------------------------------------------------------------
  // Queues around the pipeline

  logic          replay_push;
  replay_t       replay_push_data;
  logic          replay_valid;
  logic          replay_pop;
  replay_t       replay_head;
  logic    [4:0] replay_count;

  nh_fifo #(
      .WIDTH($bits(replay_t)),
      .DEPTH(REPLAY_DEPTH)
  ) u_replay (
      .i_clk,
      .i_rst_n,
      .i_push_valid(replay_push),
      .o_push_ready(),
      .i_push_data (replay_push_data),
      .o_pop_valid (replay_valid),
      .i_pop_ready (replay_pop),
      .o_pop_data  (replay_head),
      .o_count     (replay_count),
      .o_empty     (),
      .o_full      ()
  );

  // Lookups going round again from the hit FIFO
  logic                           retry_valid;
  logic       [SECTOR_ADDR_W-1:0] retry_sector;
  logic       [   ROB_SLOT_W-1:0] retry_slot;
  logic                           take_retry;

  // Error events from the decide stage and from the data decode
  logic                           tag_event_push;
  err_event_t                     tag_event_data;
  logic                           tag_event_valid;
  logic                           tag_event_pop;
  err_event_t                     tag_event_head;
  logic       [              3:0] tag_event_count;
  logic                           data_event_valid;
  logic                           data_event_pop;
  err_event_t                     data_event_head;
  logic       [              3:0] data_event_count;

  nh_fifo #(
      .WIDTH($bits(err_event_t)),
      .DEPTH(EVENT_DEPTH)
  ) u_tag_events (
      .i_clk,
      .i_rst_n,
      .i_push_valid(tag_event_push),
      .o_push_ready(),
      .i_push_data (tag_event_data),
      .o_pop_valid (tag_event_valid),
      .i_pop_ready (tag_event_pop),
      .o_pop_data  (tag_event_head),
      .o_count     (tag_event_count),
      .o_empty     (),
      .o_full      ()
  );

  // Scrub ops and data ECC counts from the hit side
  logic                     scrub_valid;
  logic [SECTOR_ADDR_W-1:0] scrub_sector;
  logic                     data_single;
  logic                     data_double;

  assign o_err_valid = tag_event_valid || data_event_valid;
  assign o_err_event = tag_event_valid ? tag_event_head : data_event_head;
  assign tag_event_pop = tag_event_valid && i_err_ready;
  assign data_event_pop = !tag_event_valid && data_event_valid && i_err_ready;

  // ---------------------------------------------------------------------------
  // Input: error-fill tag op, scrub op, invalidate walk, retry, replay, new
  // request, hint

  op_t        s1_op_r;
  logic       s1_valid_r;
  op_t        s2_op_r;
  logic       s2_valid_r;
  op_t        s3_op_r;
  logic       s3_valid_r;
  logic       write_lookup;
  logic [2:0] lookups_in_flight;
  logic       take_tagop;
  logic       take_scrub;
  logic       take_replay;
  logic       take_req;
  logic       take_hint;
  logic       room_for_new;
  op_t        in_op;
  logic       in_valid;

  assign lookups_in_flight = 3'(s1_valid_r && s1_op_r.kind == OP_LOOKUP)
      + 3'(s2_valid_r && s2_op_r.kind == OP_LOOKUP) + 3'(s3_valid_r && s3_op_r.kind == OP_LOOKUP)
      + 3'(write_lookup);

  // A new request needs room in the replay FIFO for itself and every lookup
  // ahead of it, and in the event FIFOs for every op still to report. Retries
  // come from the hit FIFO on top of that, hence the replay FIFO's spare half.
  assign room_for_new = (int'(replay_count) + int'(lookups_in_flight) < REPLAY_GATE)
      && (int'(tag_event_count) + LOOKUP_STAGES < EVENT_DEPTH)
      && (int'(data_event_count) + LOOKUP_STAGES + 2 < EVENT_DEPTH);

  assign o_tagop_ready = !init_active_r;
  assign take_tagop = i_tagop_valid && o_tagop_ready;
  assign take_scrub = !init_active_r && !take_tagop && scrub_valid;
  assign take_inv = !init_active_r && !take_tagop && !scrub_valid && inv_active_r;
  assign take_retry = !init_active_r && !take_tagop && !scrub_valid && !inv_active_r && retry_valid;
  assign take_replay = !init_active_r && !take_tagop && !scrub_valid && !inv_active_r
      && !retry_valid && replay_valid;
  assign o_req_ready = !init_active_r && !i_tagop_valid && !scrub_valid && !inv_active_r
      && !retry_valid && !replay_valid && room_for_new && !i_inv_start;
  assign take_req = i_req_valid && o_req_ready;
  assign replay_pop = take_replay;

  // Hints share the room check of new requests, which also holds a place in
  // the tag event FIFO for a hint's tag or LRU error
  assign o_hint_ready = o_req_ready && !i_req_valid;
  assign take_hint = i_hint_valid && o_hint_ready;

  always_comb begin
    in_op = '0;
    in_valid = 1'b1;
    if (take_tagop) begin
      in_op.kind = OP_TAG;
      in_op.set  = i_tagop.set;
      in_op.mshr = i_tagop.mshr;
      in_op.way  = i_tagop.way;
    end else if (take_scrub) begin
      in_op.kind   = OP_SCRUB;
      in_op.set    = scrub_sector[SET_W-1:1];
      in_op.sector = scrub_sector;
    end else if (take_inv) begin
      in_op.kind = OP_INV;
      in_op.set  = inv_set_r;
      in_op.last = (inv_set_r == '1);
    end else if (take_retry) begin
      in_op.kind = OP_LOOKUP;
      in_op.set = retry_sector[SET_W-1:1];
      in_op.sector = retry_sector;
      in_op.rob_slot = retry_slot;
      in_op.retry = 1'b1;
    end else if (take_replay) begin
      in_op.kind = OP_LOOKUP;
      in_op.set = replay_head.sector[SET_W-1:1];
      in_op.sector = replay_head.sector;
      in_op.rob_slot = replay_head.rob_slot;
      in_op.retry = replay_head.retry;
      in_op.queue = replay_head.queue;
      in_op.ways = replay_head.ways;
    end else if (take_req) begin
      in_op.kind = OP_LOOKUP;
      in_op.set = i_req.sector[SET_W-1:1];
      in_op.sector = i_req.sector;
      in_op.rob_slot = i_req.rob_slot;
      in_op.queue = i_req.queue;
      in_op.ways = i_req.ways;
    end else if (take_hint) begin
      in_op.kind = OP_HINT;
      in_op.set = i_hint.sector[SET_W-1:1];
      in_op.sector = i_hint.sector;
      in_op.queue = i_hint.queue;
      in_op.ways = i_hint.ways;
    end else begin
      in_valid = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Tag and LRU RAMs

  logic                  tag_we;
  logic [BANK_SET_W-1:0] tag_waddr;
  logic [ TAG_RAM_W-1:0] tag_wdata;
  logic [ TAG_RAM_W-1:0] tag_rdata;
  logic                  lru_we;
  logic [BANK_SET_W-1:0] lru_waddr;
  logic [LRU_CODE_W-1:0] lru_wdata;
  logic [LRU_CODE_W-1:0] lru_rdata;

  nh_ram_1r1w #(
      .DEPTH(BANK_SETS),
      .WIDTH(TAG_RAM_W),
      .HOLD_RDATA(1'b0)
  ) u_tag_ram (
      .i_clk,
      .i_re   (in_valid),
      .i_raddr(in_op.set),
      .o_rdata(tag_rdata),
      .i_we   (tag_we),
      .i_waddr(tag_waddr),
      .i_wdata(tag_wdata)
  );

  nh_ram_1r1w #(
      .DEPTH(BANK_SETS),
      .WIDTH(LRU_CODE_W),
      .HOLD_RDATA(1'b0)
  ) u_lru_ram (
      .i_clk,
      .i_re   (in_valid),
      .i_raddr(in_op.set),
      .o_rdata(lru_rdata),
      .i_we   (lru_we),
      .i_waddr(lru_waddr),
      .i_wdata(lru_wdata)
  );

  // ---------------------------------------------------------------------------
  // Read and decode stages

  logic [ TAG_RAM_W-1:0] s2_tag_raw_r;
  logic [LRU_CODE_W-1:0] s2_lru_raw_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
      s3_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= in_valid;
      s2_valid_r <= s1_valid_r;
      s3_valid_r <= s2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_op_r <= in_op;
    s2_op_r <= s1_op_r;
    s3_op_r <= s2_op_r;
    if (s1_valid_r) begin
      s2_tag_raw_r <= tag_rdata;
      s2_lru_raw_r <= lru_rdata;
    end
  end

  tag_set_t                  s2_tags;
  logic     [CACHE_WAYS-1:0] s2_tag_single;
  logic     [CACHE_WAYS-1:0] s2_tag_double;
  logic     [     LRU_W-1:0] s2_ages;
  logic                      s2_lru_single;
  logic                      s2_lru_double;

  for (genvar way = 0; way < CACHE_WAYS; way++) begin : g_tag_dec
    nh_secded_dec #(
        .DATA_W(TAG_ENTRY_W)
    ) u_dec (
        .i_code  (s2_tag_raw_r[way*TAG_CODE_W+:TAG_CODE_W]),
        .o_data  (s2_tags[way]),
        .o_single(s2_tag_single[way]),
        .o_double(s2_tag_double[way])
    );
  end

  nh_secded_dec #(
      .DATA_W(LRU_W)
  ) u_lru_dec (
      .i_code  (s2_lru_raw_r),
      .o_data  (s2_ages),
      .o_single(s2_lru_single),
      .o_double(s2_lru_double)
  );

  tag_set_t                  s3_tags_r;
  logic     [CACHE_WAYS-1:0] s3_tag_single_r;
  logic     [CACHE_WAYS-1:0] s3_tag_double_r;
  logic     [     LRU_W-1:0] s3_ages_r;
  logic                      s3_lru_single_r;
  logic                      s3_lru_double_r;

  always_ff @(posedge i_clk) begin
    s3_tags_r <= s2_tags;
    s3_ages_r <= s2_ages;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_tag_single_r <= '0;
      s3_tag_double_r <= '0;
      s3_lru_single_r <= 1'b0;
      s3_lru_double_r <= 1'b0;
    end else begin
      s3_tag_single_r <= s2_valid_r ? s2_tag_single : '0;
      s3_tag_double_r <= s2_valid_r ? s2_tag_double : '0;
      s3_lru_single_r <= s2_valid_r && s2_lru_single;
      s3_lru_double_r <= s2_valid_r && s2_lru_double;
    end
  end

  // ---------------------------------------------------------------------------
  // Decide stage

  logic      [CACHE_WAYS-1:0] filling;
  logic      [CACHE_WAYS-1:0] filling_add;
  dec_kind_e                  dec_kind;
  logic      [     WAY_W-1:0] dec_way;
  logic      [    MSHR_W-1:0] dec_mshr;
  tag_set_t                   write_tags;
  logic      [     LRU_W-1:0] write_ages;
  logic                       dec_write_tag;
  logic                       dec_write_lru;
  logic                       tag_single;
  logic                       tag_double;
  logic                       lru_single;
  logic                       lru_double;
  logic                       hit_credit;
  logic      [    HALVES-1:0] fill_full;
  logic                       decide_alloc_ok;
  logic                       decide_take;
  logic                       refetch_take;

  nh_cache_decide #(
      .BANK(BANK)
  ) u_decide (
      .i_clk,
      .i_rst_n,
      .i_valid      (s3_valid_r),
      .i_op         (s3_op_r),
      .i_tags       (s3_tags_r),
      .i_tag_single (s3_tag_single_r),
      .i_tag_double (s3_tag_double_r),
      .i_ages       (s3_ages_r),
      .i_lru_single (s3_lru_single_r),
      .i_lru_double (s3_lru_double_r),
      .i_filling    (filling),
      .i_inv        (inv_req_r),
      .i_alloc_ok   (decide_alloc_ok),
      .i_alloc_idx  (i_alloc_idx),
      .i_hit_credit (hit_credit),
      .i_fill_full  (fill_full[s3_op_r.set[0]]),
      .i_hint_room  (i_hint_room),
      .o_kind       (dec_kind),
      .o_way        (dec_way),
      .o_mshr       (dec_mshr),
      .o_write_tags (write_tags),
      .o_write_ages (write_ages),
      .o_write_tag  (dec_write_tag),
      .o_write_lru  (dec_write_lru),
      .o_filling_add(filling_add),
      .o_alloc_take (decide_take),
      .o_tag_single (tag_single),
      .o_tag_double (tag_double),
      .o_lru_single (lru_single),
      .o_lru_double (lru_double)
  );

  // ---------------------------------------------------------------------------
  // Write stage

  logic [SECTOR_ADDR_W-1:0] refetch_sector;
  logic [   ROB_SLOT_W-1:0] refetch_slot;
  logic                     s4_alloc;
  logic                     hit_in_s4;
  logic [   BANK_SET_W-1:0] hit_set;
  logic [        WAY_W-1:0] hit_way;
  logic [SECTOR_ADDR_W-1:0] hit_sector;
  logic [   ROB_SLOT_W-1:0] hit_slot;
  logic [              1:0] tag_lru_single;
  logic [              1:0] tag_lru_double;

  nh_cache_write #(
      .BANK(BANK)
  ) u_write (
      .i_clk,
      .i_rst_n,
      .i_valid         (s3_valid_r),
      .i_op            (s3_op_r),
      .i_kind          (dec_kind),
      .i_way           (dec_way),
      .i_mshr          (dec_mshr),
      .i_write_tags    (write_tags),
      .i_write_ages    (write_ages),
      .i_write_tag     (dec_write_tag),
      .i_write_lru     (dec_write_lru),
      .i_tag_single    (tag_single),
      .i_tag_double    (tag_double),
      .i_lru_single    (lru_single),
      .i_lru_double    (lru_double),
      .i_init_active   (init_active_r),
      .i_init_set      (init_set_r),
      .o_tag_we        (tag_we),
      .o_tag_waddr     (tag_waddr),
      .o_tag_wdata     (tag_wdata),
      .i_tag_flip,
      .o_lru_we        (lru_we),
      .o_lru_waddr     (lru_waddr),
      .o_lru_wdata     (lru_wdata),
      .i_lru_flip,
      .i_alloc_idx,
      .i_decide_take   (decide_take),
      .i_refetch_take  (refetch_take),
      .i_refetch_sector(refetch_sector),
      .i_refetch_slot  (refetch_slot),
      .o_alloc_take,
      .o_alloc_valid,
      .o_alloc,
      .o_write_alloc   (s4_alloc),
      .o_merge_valid,
      .o_merge,
      .i_merge_ok,
      .o_tagop_done,
      .o_tagop_done_mshr,
      .o_inv_done,
      .o_lookup        (write_lookup),
      .o_replay_valid  (replay_push),
      .o_replay        (replay_push_data),
      .o_read_valid    (hit_in_s4),
      .o_read_set      (hit_set),
      .o_read_way      (hit_way),
      .o_read_sector   (hit_sector),
      .o_read_slot     (hit_slot),
      .o_lookup_count,
      .o_hint_outcome_valid,
      .o_hint_outcome,
      .o_event_valid   (tag_event_push),
      .o_event         (tag_event_data),
      .o_ecc_single    (tag_lru_single),
      .o_ecc_double    (tag_lru_double)
  );

  assign o_tag_we = tag_we;
  assign o_lru_we = lru_we;

  // A hint in the decide stage, for the reserve of the other bank
  assign o_hint_deciding = s3_valid_r && s3_op_r.kind == OP_HINT;

  // ---------------------------------------------------------------------------
  // Hit side

  nh_cache_hit #(
      .EVENT_DEPTH(EVENT_DEPTH)
  ) u_hit (
      .i_clk,
      .i_rst_n,
      .i_fill_valid     (i_fill_valid),
      .o_fill_ready     (o_fill_ready),
      .i_fill           (i_fill),
      .o_fill_full      (fill_full),
      .o_landed_valid   (o_landed_valid),
      .o_landed_mshr    (o_landed_mshr),
      .i_decide_set     (s3_op_r.set),
      .i_filling_add    (filling_add),
      .i_tagop_clear    (dec_kind == DEC_TAG),
      .i_tagop_way      (s3_op_r.way),
      .o_filling        (filling),
      .i_read_valid     (hit_in_s4),
      .i_read_set       (hit_set),
      .i_read_way       (hit_way),
      .i_read_sector    (hit_sector),
      .i_read_slot      (hit_slot),
      .o_hit_credit     (hit_credit),
      .o_hit_valid      (o_hit_valid),
      .i_hit_ready      (i_hit_ready),
      .o_hit            (o_hit),
      .o_retry_valid    (retry_valid),
      .o_retry_sector   (retry_sector),
      .o_retry_slot     (retry_slot),
      .i_retry_taken    (take_retry),
      .i_alloc_ok       (i_alloc_ok),
      .i_write_alloc    (s4_alloc),
      .i_decide_take    (decide_take),
      .o_decide_alloc_ok(decide_alloc_ok),
      .o_refetch_take   (refetch_take),
      .o_refetch_sector (refetch_sector),
      .o_refetch_slot   (refetch_slot),
      .o_refetch_ahead,
      .o_refetch_ahead_sector,
      .o_scrub_valid    (scrub_valid),
      .o_scrub_sector   (scrub_sector),
      .i_scrub_taken    (take_scrub),
      .o_event_valid    (data_event_valid),
      .i_event_pop      (data_event_pop),
      .o_event          (data_event_head),
      .o_event_count    (data_event_count),
      .o_ecc_single     (data_single),
      .o_ecc_double     (data_double),
      .o_data_we        (o_data_we),
      .i_data_flip      (i_data_flip)
  );

  // ECC counts of this cycle
  assign o_ecc_single = {data_single, tag_lru_single};
  assign o_ecc_double = {data_double, tag_lru_double};

`ifndef SYNTHESIS
  a_req_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_req_valid |-> i_req.sector[0] == 1'(BANK))
  else $error("nh_cache_bank: request for the other bank");

  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_req_valid && !o_req_ready |=> i_req_valid && $stable(
      i_req
  ))
  else $error("nh_cache_bank: request changed while waiting");

  a_replay_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      replay_push |-> int'(replay_count) < REPLAY_DEPTH)
  else $error("nh_cache_bank: replay FIFO overflow");

  a_event_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tag_event_push |-> int'(tag_event_count) < EVENT_DEPTH)
  else $error("nh_cache_bank: tag error event FIFO overflow");

  a_scrub_goes_in :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      scrub_valid && !i_tagop_valid |-> take_scrub)
  else $error("nh_cache_bank: scrub op held back");

  a_refetch_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(refetch_take && decide_take))
  else $error("nh_cache_bank: refetch and decide stage took one candidate");

  a_hint_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_hint_valid |-> i_hint.sector[0] == 1'(BANK))
  else $error("nh_cache_bank: hint for the other bank");

  a_hint_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take_hint |-> !i_req_valid && !take_tagop && !take_scrub && !take_inv && !take_retry
      && !take_replay && !i_inv_start)
  else $error("nh_cache_bank: hint entered beside another op");

  a_hint_outcome :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take_hint |-> ##LOOKUP_STAGES o_hint_outcome_valid)
  else $error("nh_cache_bank: accepted hint gave no outcome");

  a_hint_outcome_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_hint_outcome_valid |-> $past(
      take_hint, LOOKUP_STAGES
  ))
  else $error("nh_cache_bank: hint outcome without a hint");

  a_hint_outcome_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_hint_outcome_valid |-> $onehot(
      o_hint_outcome
  ))
  else $error("nh_cache_bank: hint outcome not one-hot");

  a_no_lookup_during_walk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) init_active_r |-> !in_valid)
  else $error("nh_cache_bank: pipeline busy during the reset walk");
`endif

endmodule
