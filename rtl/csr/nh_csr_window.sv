// The 8-bag window. Each window slot holds the bag it is issuing and the next
// bag of that slot, and keeps a ring of 16 index beats and one of 16 weight
// beats that the prefetcher fills with control bursts. Each cycle one token
// leaves, taken round-robin from the slots whose next index has landed, and
// a bag's last token waits until every earlier bag has closed. The close
// queue also orders the poisoned closes and the end-of-job token of a job
// that ends early. A beat holds 4 or 8 indices, or 8 to 32 delta codes, and
// a delta bag keeps its base with it for the token stage. A short bag reads
// the short-bag rings of nh_csr_short instead of its slot's rings. Behind an
// UPDATE's gradient bag G(u) we open its row bag W(u) into the next slot,
// one token of row r with no buffer read, before any other item.
module nh_csr_window
  import nh_pkg::*;
  import nh_csr_pkg::*;
#(
    // Proofs run with fewer slots. The names hide the package's on purpose.
    /* verilator lint_off VARHIDDEN */
    parameter int WINDOW_SLOTS = nh_pkg::WINDOW_SLOTS,
    parameter int WINDOW_W = $clog2(WINDOW_SLOTS)
    /* verilator lint_on VARHIDDEN */
) (
    input logic i_clk,
    input logic i_rst_n,

    // Job state
    input logic        [NUM_JOB_SLOTS-1:0] i_ending,
    input err_reason_e [NUM_JOB_SLOTS-1:0] i_end_reason,
    input logic        [NUM_JOB_SLOTS-1:0] i_job_quiet,

    // Bags and job ends from the opener
    input  logic       i_item_valid,
    output logic       o_item_ready,
    input  open_item_t i_item,

    // Index and weight bursts
    output logic      o_req_valid,
    input  logic      i_req_take,
    output read_req_t o_req,

    // Landed beats
    input logic  i_land_valid,
    input land_t i_land,

    // Short-bag rings, the entries read and those handed back
    input  logic   [1:0][  SHORT_BEATS-1:0] i_short_landed,
    input  logic   [1:0][  SHORT_BEATS-1:0] i_short_fail,
    input  logic   [1:0][  SHORT_BEATS-1:0] i_short_timeout,
    input  logic   [1:0][  SHORT_BEATS-1:0] i_short_used,
    output logic   [1:0]                    o_short_use_valid,
    output logic   [1:0][SHORT_ENTRY_W-1:0] o_short_use_entry,
    output freed_t                          o_freed,

    // Tokens
    output logic   o_token_valid,
    input  logic   i_token_ready,
    output token_t o_token,

    // Closes
    output logic                  o_bag_closed,
    output logic [JOB_SLOT_W-1:0] o_bag_closed_job,
    output logic                  o_eoj,
    output logic [JOB_SLOT_W-1:0] o_eoj_job,

    // Uncorrectable buffer word, and corrected and uncorrectable reads
    output end_req_t       o_end,
    output logic     [1:0] o_ecc_single,
    output logic     [1:0] o_ecc_double
);

  localparam int KINDS = 2;
  localparam int KIND_IDX = 0;
  localparam int KIND_WGT = 1;
  localparam int PF_COUNT = KINDS * WINDOW_SLOTS;
  localparam int PF_W = $clog2(PF_COUNT);
  localparam int CLOSE_DEPTH = 2 * WINDOW_SLOTS + NUM_JOB_SLOTS;
  localparam int CLOSE_COUNT_W = $clog2(CLOSE_DEPTH + 1);
  localparam int MIN_BURST = 4;

  typedef enum logic [1:0] {
    PF_NONE,
    PF_CUR,
    PF_NXT
  } prefetch_e;

  // Bags per slot, the issuing one in entry 0 and the next in entry 1
  bag_t       [ WINDOW_SLOTS-1:0][              1:0]                    queue_r;
  bag_t       [ WINDOW_SLOTS-1:0][              1:0]                    queue_nxt;
  logic       [ WINDOW_SLOTS-1:0][              1:0]                    queue_count_r;
  logic       [ WINDOW_SLOTS-1:0][              1:0]                    queue_count_nxt;
  logic       [     WINDOW_W-1:0]                                       seq_r;

  // Issue progress of each slot's bag
  logic       [ WINDOW_SLOTS-1:0][    BAG_LEN_W-1:0]                    left_r;
  logic       [ WINDOW_SLOTS-1:0][    BAG_LEN_W-1:0]                    left_nxt;
  logic       [ WINDOW_SLOTS-1:0][        POS_W-1:0]                    pos_r;
  logic       [ WINDOW_SLOTS-1:0][        POS_W-1:0]                    pos_nxt;
  logic       [ WINDOW_SLOTS-1:0][   IDX_LANE_W-1:0]                    idx_lane_r;
  logic       [ WINDOW_SLOTS-1:0][   IDX_LANE_W-1:0]                    idx_lane_nxt;
  logic       [ WINDOW_SLOTS-1:0][   IDX_LANE_W-1:0]                    idx_lane_max;
  logic       [ WINDOW_SLOTS-1:0][       LANE_W-1:0]                    wgt_lane_r;
  logic       [ WINDOW_SLOTS-1:0][       LANE_W-1:0]                    wgt_lane_nxt;
  logic       [ WINDOW_SLOTS-1:0]                                       started_r;
  logic       [ WINDOW_SLOTS-1:0]                                       started_nxt;
  logic       [ WINDOW_SLOTS-1:0]                                       drain_r;
  logic       [ WINDOW_SLOTS-1:0]                                       drain_nxt;
  logic       [ WINDOW_SLOTS-1:0][OUTSTANDING_W-1:0]                    outstanding_r;
  logic       [ WINDOW_SLOTS-1:0][OUTSTANDING_W-1:0]                    outstanding_nxt;
  logic       [        KINDS-1:0][ WINDOW_SLOTS-1:0][SHORT_ENTRY_W-1:0] short_ptr_r;
  logic       [        KINDS-1:0][ WINDOW_SLOTS-1:0][SHORT_ENTRY_W-1:0] short_ptr_nxt;

  // Rings and prefetch, per kind and slot
  prefetch_e  [        KINDS-1:0][ WINDOW_SLOTS-1:0]                    pf_state_r;
  prefetch_e  [        KINDS-1:0][ WINDOW_SLOTS-1:0]                    pf_state_nxt;
  logic       [        KINDS-1:0][ WINDOW_SLOTS-1:0][  BEAT_ADDR_W-1:0] pf_addr_r;
  logic       [        KINDS-1:0][ WINDOW_SLOTS-1:0][  BEAT_ADDR_W-1:0] pf_addr_nxt;
  logic       [        KINDS-1:0][ WINDOW_SLOTS-1:0][      BEATS_W-1:0] pf_left_r;
  logic       [        KINDS-1:0][ WINDOW_SLOTS-1:0][      BEATS_W-1:0] pf_left_nxt;
  logic       [        KINDS-1:0][ WINDOW_SLOTS-1:0][ SLOT_ENTRY_W-1:0] write_ptr_r;
  logic       [        KINDS-1:0][ WINDOW_SLOTS-1:0][ SLOT_ENTRY_W-1:0] write_ptr_nxt;
  logic       [        KINDS-1:0][ WINDOW_SLOTS-1:0][ SLOT_ENTRY_W-1:0] read_ptr_r;
  logic       [        KINDS-1:0][ WINDOW_SLOTS-1:0][ SLOT_ENTRY_W-1:0] read_ptr_nxt;
  logic       [        KINDS-1:0][ WINDOW_SLOTS-1:0][  SLOT_USED_W-1:0] used_r;
  logic       [        KINDS-1:0][ WINDOW_SLOTS-1:0][  SLOT_USED_W-1:0] used_nxt;
  logic       [        KINDS-1:0][ WINDOW_SLOTS-1:0][   SLOT_BEATS-1:0] landed_r;
  logic       [        KINDS-1:0][ WINDOW_SLOTS-1:0][   SLOT_BEATS-1:0] landed_nxt;

  // Prefetch choice
  logic       [     PF_COUNT-1:0]                                       pf_want;
  logic       [     PF_COUNT-1:0][      BURST_W-1:0]                    pf_beats;
  logic       [     PF_COUNT-1:0]                                       pf_grant;
  logic       [         PF_W-1:0]                                       pf_grant_idx;
  logic                                                                 pf_any;
  logic                                                                 pf_take;
  logic       [      BURST_W-1:0]                                       take_beats;
  logic       [      BEATS_W-1:0]                                       take_done;
  logic       [              2:0]                                       take_lanes_log;
  bag_t                                                                 take_bag;

  // Close order
  logic                                                                 close_push;
  logic                                                                 close_push_ready;
  close_t                                                               close_in;
  logic                                                                 close_valid;
  logic                                                                 close_pop;
  close_t                                                               close_head;
  logic       [CLOSE_COUNT_W-1:0]                                       unused_close_count;
  logic                                                                 unused_close_empty;
  logic                                                                 unused_close_full;

  // Picking
  logic                                                                 item_take;
  logic                                                                 item_drop;
  logic                                                                 item_bag;
  logic                                                                 row_wait_r;
  bag_t                                                                 row_r;
  logic                                                                 row_take;
  open_item_t                                                           in_item;
  logic       [              1:0][ WINDOW_SLOTS-1:0]                    closing_r;
  logic                                                                 seq_room;
  logic       [ WINDOW_SLOTS-1:0]                                       slot_last;
  logic       [ WINDOW_SLOTS-1:0]                                       slot_ready;
  logic       [ WINDOW_SLOTS-1:0]                                       unused_slot_grant;
  logic       [     WINDOW_W-1:0]                                       pick_slot;
  logic                                                                 slot_any;
  logic                                                                 credit;
  logic                                                                 eoj_clear;
  logic                                                                 pick_eoj;
  logic                                                                 pick_poison;
  logic                                                                 pick_row;
  logic       [     WINDOW_W-1:0]                                       close_slot;
  bag_t                                                                 pick_bag;
  logic                                                                 pick_empty;
  logic                                                                 pick_last;
  logic       [ WINDOW_SLOTS-1:0]                                       pop;
  logic       [ WINDOW_SLOTS-1:0]                                       flush;
  pick_t                                                                pick;

  // Buffer reads
  logic       [   BUF_ADDR_W-1:0]                                       read_idx_addr;
  logic       [   BUF_ADDR_W-1:0]                                       read_wgt_addr;
  logic       [NUM_JOB_SLOTS-1:0]                                       reading;

  // Land writes
  logic                                                                 land_slot;
  logic                                                                 land_short;
  logic                                                                 land_idx;
  logic                                                                 land_wgt;
  logic       [   BUF_ADDR_W-1:0]                                       land_addr;
  logic                                                                 land_kind;

  // Bags in. A bag of a job that has already ended is taken and dropped, so
  // that no bag opens after the end. A row bag waiting behind its gradient
  // bag goes first, and opens even when its job has ended, because its entry
  // is open and must output both bags.
  always_comb begin
    in_item = i_item;
    if (row_wait_r) begin
      in_item = '0;
      in_item.bag = row_r;
    end
  end

  assign item_drop = !row_wait_r && !i_item.eoj && i_ending[i_item.bag.job];
  assign item_bag = row_wait_r || (!i_item.eoj && !item_drop);

  // A closed bag keeps its room while its last token is in the two read and
  // decode stages. An uncorrectable word found there poisons that bag too, so
  // it must still count among the window's open bags at the job's end.
  assign seq_room = 3'(queue_count_r[seq_r]) + 3'(closing_r[0][seq_r])
      + 3'(closing_r[1][seq_r]) < 3'd2;
  assign o_item_ready = !row_wait_r
      && (item_drop || (close_push_ready && (i_item.eoj || seq_room)));
  assign row_take = row_wait_r && close_push_ready && seq_room;
  assign item_take = (i_item_valid && o_item_ready) || row_take;

  assign close_push = item_take && !item_drop;
  always_comb begin
    close_in = '0;
    close_in.eoj = in_item.eoj;
    close_in.freed = in_item.freed;
    close_in.job = in_item.bag.job;
    close_in.win = seq_r;
  end

  // The row bag of a gradient bag just opened
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_wait_r <= 1'b0;
      row_r <= '0;
    end else begin
      if (row_take) begin
        row_wait_r <= 1'b0;
      end else if (item_take && item_bag && in_item.bag.update && !in_item.bag.row_bag) begin
        row_wait_r <= 1'b1;
        row_r <= row_bag_of(in_item.bag.job, in_item.bag.bag, in_item.bag.base);
      end
    end
  end

  nh_fifo #(
      .WIDTH($bits(close_t)),
      .DEPTH(CLOSE_DEPTH)
  ) u_close (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(close_push),
      .o_push_ready(close_push_ready),
      .i_push_data (close_in),
      .o_pop_valid (close_valid),
      .i_pop_ready (close_pop),
      .o_pop_data  (close_head),
      .o_count     (unused_close_count),
      .o_empty     (unused_close_empty),
      .o_full      (unused_close_full)
  );

  // Slots that can issue. A last token goes only when its bag heads the close order.
  assign close_slot = close_head.win;

  always_comb begin
    for (int slot = 0; slot < WINDOW_SLOTS; slot++) begin
      logic data_ready;
      logic [KINDS-1:0] kind_ready;
      for (int kind = 0; kind < KINDS; kind++) begin
        kind_ready[kind] = queue_r[slot][0].short_bag
            ? i_short_landed[kind][short_ptr_r[kind][slot]]
            : landed_r[kind][slot][read_ptr_r[kind][slot]];
      end
      slot_last[slot] = left_r[slot] <= BAG_LEN_W'(1);
      data_ready = left_r[slot] == '0 || queue_r[slot][0].row_bag
          || (kind_ready[KIND_IDX] && (!queue_r[slot][0].wsum || kind_ready[KIND_WGT]));
      slot_ready[slot] = queue_count_r[slot] != '0 && !drain_r[slot]
          && !i_ending[queue_r[slot][0].job] && data_ready
          && (!slot_last[slot] || (close_valid && !close_head.eoj
                                   && close_slot == WINDOW_W'(slot)));
    end
  end

  nh_rr_arb #(
      .N(WINDOW_SLOTS)
  ) u_slot_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (slot_ready),
      .i_take     (pick_row),
      .o_grant    (unused_slot_grant),
      .o_grant_idx(pick_slot),
      .o_any      (slot_any)
  );

  // The end of a job waits until its reads are back, its record has gone and
  // none of its tokens is still being decoded, so that a late uncorrectable
  // word still reaches the job's outcome.
  assign eoj_clear = !reading[close_head.job];
  assign pick_eoj = credit && close_valid && close_head.eoj && i_job_quiet[close_head.job]
      && eoj_clear;
  assign pick_poison = credit && close_valid && !close_head.eoj
      && i_ending[queue_r[close_slot][0].job];
  assign pick_row = credit && slot_any && !pick_eoj && !pick_poison;
  assign close_pop = pick_eoj || pick_poison || (pick_row && slot_last[pick_slot]);

  assign pick_bag = pick_poison ? queue_r[close_slot][0] : queue_r[pick_slot][0];
  assign pick_empty = left_r[pick_slot] == '0;
  assign pick_last = slot_last[pick_slot];

  always_comb begin
    pick = '0;
    if (pick_eoj) begin
      pick.token.job_slot = close_head.job;
      pick.token.no_row = 1'b1;
      pick.token.eoj = 1'b1;
    end else if (pick_poison) begin
      pick.token.job_slot = pick_bag.job;
      pick.token.win_slot = close_slot;
      pick.token.bag = pick_bag.bag;
      pick.token.first = !started_r[close_slot];
      pick.token.last = 1'b1;
      pick.token.no_row = 1'b1;
      pick.token.poison = 1'b1;
      pick.token.reason = i_end_reason[pick_bag.job];
      pick.token.row_bag = pick_bag.row_bag;
    end else begin
      pick.token.job_slot = pick_bag.job;
      pick.token.win_slot = pick_slot;
      pick.token.bag = pick_bag.bag;
      pick.token.first = !started_r[pick_slot];
      pick.token.last = pick_last;
      pick.token.no_row = pick_empty;
      pick.idx_lane = idx_lane_r[pick_slot];
      pick.wgt_lane = wgt_lane_r[pick_slot];
      pick.idx64 = pick_bag.idx64;
      pick.delta = pick_bag.delta;
      pick.code_w = pick_bag.code_w;
      pick.base = pick_bag.base;
      pick.read_idx = !pick_empty && !pick_bag.row_bag;
      pick.read_wgt = !pick_empty && !pick_bag.row_bag && pick_bag.wsum;
      pick.token.row_bag = pick_bag.row_bag;
      if (pick_bag.row_bag) begin
        pick.token.index = INDEX_W'(pick_bag.base);
      end
      pick.idx_first_use = !started_r[pick_slot] || idx_lane_r[pick_slot] == '0;
      pick.wgt_first_use = !started_r[pick_slot] || wgt_lane_r[pick_slot] == '0;
      pick.pos = pos_r[pick_slot];

      // A short-bag entry can serve several bags, so its first read is its own
      if (pick_bag.short_bag) begin
        pick.short_bag = 1'b1;
        pick.idx_first_use = !i_short_used[KIND_IDX][short_ptr_r[KIND_IDX][pick_slot]];
        pick.wgt_first_use = !i_short_used[KIND_WGT][short_ptr_r[KIND_WGT][pick_slot]];
        pick.idx_fail = i_short_fail[KIND_IDX][short_ptr_r[KIND_IDX][pick_slot]];
        pick.idx_timeout = i_short_timeout[KIND_IDX][short_ptr_r[KIND_IDX][pick_slot]];
        pick.wgt_fail = pick_bag.wsum && i_short_fail[KIND_WGT][short_ptr_r[KIND_WGT][pick_slot]];
        pick.wgt_timeout = i_short_timeout[KIND_WGT][short_ptr_r[KIND_WGT][pick_slot]];
      end
    end
  end

  // A short bag's entries sit in rings of their own in the token stage
  assign read_idx_addr = pick_bag.short_bag ? BUF_ADDR_W'(short_ptr_r[KIND_IDX][pick_slot])
                                            : {pick_slot, read_ptr_r[KIND_IDX][pick_slot]};
  assign read_wgt_addr = pick_bag.short_bag ? BUF_ADDR_W'(short_ptr_r[KIND_WGT][pick_slot])
                                            : {pick_slot, read_ptr_r[KIND_WGT][pick_slot]};

  always_comb begin
    for (int kind = 0; kind < KINDS; kind++) begin
      o_short_use_valid[kind] = pick_row && !pick_empty && pick_bag.short_bag
          && (kind == KIND_IDX || pick_bag.wsum);
      o_short_use_entry[kind] = short_ptr_r[kind][pick_slot];
    end
  end

  // A bag closed poisoned may leave reads of its entries under way, so only
  // the job's end hands those back
  always_comb begin
    o_freed = close_head.freed;
    o_freed.valid = (pick_eoj || (pick_row && slot_last[pick_slot])) && close_head.freed.valid;
  end

  always_comb begin
    pop = '0;
    if (pick_poison) begin
      pop[close_slot] = 1'b1;
    end
    if (pick_row && pick_last) begin
      pop[pick_slot] = 1'b1;
    end
  end

  // Last index lane of a beat for each slot's head bag
  always_comb begin
    for (int slot = 0; slot < WINDOW_SLOTS; slot++) begin
      idx_lane_max[slot] =
          IDX_LANE_W'((6'd32 >> index_size_log(queue_r[slot][0].idx64, queue_r[slot][0].delta,
                                               queue_r[slot][0].code_w)) - 1'b1);
    end
  end

  // Prefetch candidates
  always_comb begin
    for (int kind = 0; kind < KINDS; kind++) begin
      for (int slot = 0; slot < WINDOW_SLOTS; slot++) begin
        logic [ JOB_SLOT_W-1:0] job;
        logic [SLOT_USED_W-1:0] free;
        logic [  PAGE_BEAT_W:0] to_page;
        logic [    BURST_W-1:0] cap;
        logic [    BURST_W-1:0] least;
        job = (pf_state_r[kind][slot] == PF_NXT) ? queue_r[slot][1].job : queue_r[slot][0].job;
        free = SLOT_USED_W'(SLOT_BEATS) - used_r[kind][slot];
        to_page = (PAGE_BEAT_W + 1)'(PAGE_BEATS) - {1'b0, pf_addr_r[kind][slot][PAGE_BEAT_W-1:0]};
        cap = BURST_W'(BURST_MAX);
        if (pf_left_r[kind][slot] < BEATS_W'(cap)) begin
          cap = BURST_W'(pf_left_r[kind][slot]);
        end
        if (to_page < (PAGE_BEAT_W + 1)'(cap)) begin
          cap = BURST_W'(to_page);
        end
        least = (cap < BURST_W'(MIN_BURST)) ? cap : BURST_W'(MIN_BURST);
        pf_beats[kind*WINDOW_SLOTS+slot] = (cap <= free) ? cap : free;
        pf_want[kind*WINDOW_SLOTS+slot] = pf_state_r[kind][slot] != PF_NONE
            && pf_left_r[kind][slot] != '0 && !drain_r[slot] && !i_ending[job]
            && free >= least;
      end
    end
  end

  nh_rr_arb #(
      .N(PF_COUNT)
  ) u_pf_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (pf_want),
      .i_take     (pf_take),
      .o_grant    (pf_grant),
      .o_grant_idx(pf_grant_idx),
      .o_any      (pf_any)
  );

  assign o_req_valid = pf_any;
  assign pf_take = pf_any && i_req_take;
  assign take_beats = pf_beats[pf_grant_idx];

  // Position of the burst's first index, for an error record
  always_comb begin
    logic kind;
    logic [WINDOW_W-1:0] slot;
    kind = pf_grant_idx[PF_W-1];
    slot = pf_grant_idx[WINDOW_W-1:0];
    take_bag = (pf_state_r[kind][slot] == PF_NXT) ? queue_r[slot][1] : queue_r[slot][0];
    if (kind) begin
      take_done = take_bag.wgt_beats - pf_left_r[kind][slot];
      take_lanes_log = 3'd3;
    end else begin
      take_done = take_bag.idx_beats - pf_left_r[kind][slot];
      take_lanes_log = 3'(BEAT_BYTES_W) -
          3'(index_size_log(take_bag.idx64, take_bag.delta, take_bag.code_w));
    end
    o_req = '0;
    o_req.addr = pf_addr_r[kind][slot];
    o_req.beats = take_beats;
    o_req.kind = kind ? KIND_WEIGHT : KIND_INDEX;
    o_req.job = take_bag.job;
    o_req.win = slot;
    o_req.entry = OFF_ENTRY_W'(write_ptr_r[kind][slot]);
    o_req.pos = take_bag.pos;
    if (take_done != '0) begin
      o_req.pos = take_bag.pos + (POS_W'(take_done) << take_lanes_log)
          - (kind ? POS_W'(take_bag.wgt_lane) : POS_W'(take_bag.idx_lane));
    end
  end

  // Landing. A short-bag beat carries its stream read in the window field.
  assign land_slot = i_land_valid && (i_land.kind == KIND_INDEX || i_land.kind == KIND_WEIGHT);
  assign land_short = i_land.kind == KIND_SHORT_INDEX || i_land.kind == KIND_SHORT_WEIGHT;
  assign land_kind = i_land.kind == KIND_WEIGHT || i_land.kind == KIND_SHORT_WEIGHT;
  assign land_idx = i_land_valid && !land_kind;
  assign land_wgt = i_land_valid && land_kind;
  assign land_addr = land_short ? BUF_ADDR_W'(i_land.entry[SHORT_ENTRY_W-1:0])
                                : {i_land.win, i_land.entry[SLOT_ENTRY_W-1:0]};

  // Slot state
  always_comb begin
    queue_nxt = queue_r;
    queue_count_nxt = queue_count_r;
    left_nxt = left_r;
    pos_nxt = pos_r;
    idx_lane_nxt = idx_lane_r;
    wgt_lane_nxt = wgt_lane_r;
    started_nxt = started_r;
    drain_nxt = drain_r;
    outstanding_nxt = outstanding_r;
    short_ptr_nxt = short_ptr_r;
    pf_state_nxt = pf_state_r;
    pf_addr_nxt = pf_addr_r;
    pf_left_nxt = pf_left_r;
    write_ptr_nxt = write_ptr_r;
    read_ptr_nxt = read_ptr_r;
    used_nxt = used_r;
    landed_nxt = landed_r;
    flush = '0;

    for (int slot = 0; slot < WINDOW_SLOTS; slot++) begin
      logic take_here;
      logic [KINDS-1:0] take_kind;
      logic head_moves;
      for (int kind = 0; kind < KINDS; kind++) begin
        take_kind[kind] = pf_take && pf_grant[kind*WINDOW_SLOTS+slot];
      end
      take_here = |take_kind;

      // Token issued, each beat freed once used up
      if (pick_row && pick_slot == WINDOW_W'(slot) && !pick_empty) begin
        left_nxt[slot] = left_r[slot] - 1'b1;
        pos_nxt[slot] = pos_r[slot] + 1'b1;
        started_nxt[slot] = 1'b1;
        if (pick_last || idx_lane_r[slot] == idx_lane_max[slot]) begin
          idx_lane_nxt[slot] = '0;
          if (queue_r[slot][0].short_bag) begin
            short_ptr_nxt[KIND_IDX][slot] = short_ptr_r[KIND_IDX][slot] + 1'b1;
          end else if (!queue_r[slot][0].row_bag) begin
            landed_nxt[KIND_IDX][slot][read_ptr_r[KIND_IDX][slot]] = 1'b0;
            read_ptr_nxt[KIND_IDX][slot] = read_ptr_r[KIND_IDX][slot] + 1'b1;
            used_nxt[KIND_IDX][slot] = used_nxt[KIND_IDX][slot] - 1'b1;
          end
        end else begin
          idx_lane_nxt[slot] = idx_lane_r[slot] + 1'b1;
        end
        if (queue_r[slot][0].wsum) begin
          if (pick_last || wgt_lane_r[slot] == LANE_W'(LANES_32 - 1)) begin
            wgt_lane_nxt[slot] = '0;
            if (queue_r[slot][0].short_bag) begin
              short_ptr_nxt[KIND_WGT][slot] = short_ptr_r[KIND_WGT][slot] + 1'b1;
            end else begin
              landed_nxt[KIND_WGT][slot][read_ptr_r[KIND_WGT][slot]] = 1'b0;
              read_ptr_nxt[KIND_WGT][slot] = read_ptr_r[KIND_WGT][slot] + 1'b1;
              used_nxt[KIND_WGT][slot] = used_nxt[KIND_WGT][slot] - 1'b1;
            end
          end else begin
            wgt_lane_nxt[slot] = wgt_lane_r[slot] + 1'b1;
          end
        end
      end

      // Burst requested
      for (int kind = 0; kind < KINDS; kind++) begin
        if (take_kind[kind]) begin
          pf_addr_nxt[kind][slot] = pf_addr_r[kind][slot] + BEAT_ADDR_W'(take_beats);
          pf_left_nxt[kind][slot] = pf_left_r[kind][slot] - BEATS_W'(take_beats);
          write_ptr_nxt[kind][slot] = write_ptr_r[kind][slot] + SLOT_ENTRY_W'(take_beats);
          used_nxt[kind][slot] = used_nxt[kind][slot] + take_beats;
        end
      end

      // Beat landed
      if (land_slot && i_land.win == WINDOW_W'(slot)) begin
        landed_nxt[land_kind][slot][i_land.entry[SLOT_ENTRY_W-1:0]] = 1'b1;
      end
      outstanding_nxt[slot] = outstanding_r[slot] + OUTSTANDING_W'(take_here)
          - OUTSTANDING_W'(land_slot && i_land.last && i_land.win == WINDOW_W'(slot));

      // Bag closed, next bag moves up
      if (pop[slot]) begin
        queue_nxt[slot][0] = queue_r[slot][1];
        queue_count_nxt[slot] = queue_count_r[slot] - 1'b1;
        started_nxt[slot] = 1'b0;
      end
      if (pick_poison && close_slot == WINDOW_W'(slot)) begin
        drain_nxt[slot] = 1'b1;
      end

      // New bag
      if (item_take && item_bag && seq_r == WINDOW_W'(slot)) begin
        queue_nxt[slot][queue_count_nxt[slot][0]] = in_item.bag;
        queue_count_nxt[slot] = queue_count_nxt[slot] + 1'b1;
      end

      // Issue state follows the head bag
      head_moves = pop[slot] || (queue_count_r[slot] == '0 && queue_count_nxt[slot] != '0);
      if (head_moves) begin
        left_nxt[slot] = queue_nxt[slot][0].len;
        pos_nxt[slot] = queue_nxt[slot][0].pos;
        idx_lane_nxt[slot] = queue_nxt[slot][0].idx_lane;
        wgt_lane_nxt[slot] = queue_nxt[slot][0].wgt_lane;
        short_ptr_nxt[KIND_IDX][slot] = queue_nxt[slot][0].idx_entry;
        short_ptr_nxt[KIND_WGT][slot] = queue_nxt[slot][0].wgt_entry;
      end

      // Prefetch follows the bags
      flush[slot] = drain_r[slot] && outstanding_r[slot] == '0;
      for (int kind = 0; kind < KINDS; kind++) begin
        logic load_now;
        logic load_next;
        load_now  = 1'b0;
        load_next = 1'b0;
        if (flush[slot]) begin
          pf_state_nxt[kind][slot] = PF_NONE;
        end else if (pop[slot]) begin
          pf_state_nxt[kind][slot] = (pf_state_r[kind][slot] == PF_NXT) ? PF_CUR : PF_NONE;
        end else if (pf_state_r[kind][slot] == PF_NONE && queue_count_r[slot] != '0
                     && !drain_r[slot]) begin
          pf_state_nxt[kind][slot] = PF_CUR;
          load_now = 1'b1;
        end else if (pf_state_r[kind][slot] == PF_CUR && pf_left_r[kind][slot] == '0
                     && queue_count_r[slot] == 2'd2) begin
          pf_state_nxt[kind][slot] = PF_NXT;
          load_now = 1'b1;
          load_next = 1'b1;
        end
        if (load_now) begin
          pf_addr_nxt[kind][slot] = (kind == KIND_WGT) ? queue_r[slot][load_next].wgt_addr
                                                       : queue_r[slot][load_next].idx_addr;
          pf_left_nxt[kind][slot] = (kind == KIND_WGT) ? queue_r[slot][load_next].wgt_beats
                                                       : queue_r[slot][load_next].idx_beats;
        end
      end

      // Both rings cleared once an early close has drained
      if (flush[slot]) begin
        drain_nxt[slot] = 1'b0;
        for (int kind = 0; kind < KINDS; kind++) begin
          write_ptr_nxt[kind][slot] = '0;
          read_ptr_nxt[kind][slot] = '0;
          used_nxt[kind][slot] = '0;
          landed_nxt[kind][slot] = '0;
          pf_left_nxt[kind][slot] = '0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_r <= '0;
      queue_count_r <= '0;
      seq_r <= '0;
      left_r <= '0;
      pos_r <= '0;
      idx_lane_r <= '0;
      wgt_lane_r <= '0;
      started_r <= '0;
      drain_r <= '0;
      outstanding_r <= '0;
      short_ptr_r <= '0;
      pf_state_r <= {PF_COUNT{PF_NONE}};
      pf_addr_r <= '0;
      pf_left_r <= '0;
      write_ptr_r <= '0;
      read_ptr_r <= '0;
      used_r <= '0;
      landed_r <= '0;
      closing_r <= '0;
    end else begin
      queue_r <= queue_nxt;
      queue_count_r <= queue_count_nxt;
      if (item_take && item_bag) begin
        seq_r <= seq_r + 1'b1;
      end
      left_r <= left_nxt;
      pos_r <= pos_nxt;
      idx_lane_r <= idx_lane_nxt;
      wgt_lane_r <= wgt_lane_nxt;
      started_r <= started_nxt;
      drain_r <= drain_nxt;
      outstanding_r <= outstanding_nxt;
      short_ptr_r <= short_ptr_nxt;
      pf_state_r <= pf_state_nxt;
      pf_addr_r <= pf_addr_nxt;
      pf_left_r <= pf_left_nxt;
      write_ptr_r <= write_ptr_nxt;
      read_ptr_r <= read_ptr_nxt;
      used_r <= used_nxt;
      landed_r <= landed_nxt;
      closing_r <= {closing_r[0], pop};
    end
  end

  // Buffer reads and tokens out
  nh_csr_token u_token (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_pick_valid (pick_eoj || pick_poison || pick_row),
      .i_pick       (pick),
      .i_idx_addr   (read_idx_addr),
      .i_wgt_addr   (read_wgt_addr),
      .o_credit     (credit),
      .o_reading    (reading),
      .i_land_idx   (land_idx),
      .i_land_wgt   (land_wgt),
      .i_land_short (land_short),
      .i_land_addr  (land_addr),
      .i_land_code  (i_land.code),
      .o_token_valid(o_token_valid),
      .i_token_ready(i_token_ready),
      .o_token      (o_token),
      .o_end        (o_end),
      .o_ecc_single (o_ecc_single),
      .o_ecc_double (o_ecc_double)
  );

  // Fields read elsewhere
  logic unused_bits;
  assign unused_bits = ^{i_land.job, i_land.err, take_bag, pick_bag};

  // An UPDATE counts its entries, each closed with its row bag
  assign o_bag_closed = (pick_poison || (pick_row && pick_last))
      && (!pick_bag.update || pick_bag.row_bag);
  assign o_bag_closed_job = pick_bag.job;
  assign o_eoj = pick_eoj;
  assign o_eoj_job = close_head.job;

`ifndef SYNTHESIS
  a_item_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_item_valid && !o_item_ready |=> i_item_valid && $stable(
      i_item
  ))
  else $error("nh_csr_window: opener item changed before it was taken");

  a_take_wanted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_req_take |-> o_req_valid)
  else $error("nh_csr_window: burst taken that was not asked for");

  a_close_head_bag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      close_valid && !close_head.eoj |-> queue_count_r[close_slot] != '0
      && queue_r[close_slot][0].job == close_head.job)
  else $error("nh_csr_window: close order points at an empty slot");

  a_read_landed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pick_row && pick.read_idx |-> (pick_bag.short_bag
      ? i_short_landed[KIND_IDX][short_ptr_r[KIND_IDX][pick_slot]]
      : landed_r[KIND_IDX][pick_slot][read_ptr_r[KIND_IDX][pick_slot]]))
  else $error("nh_csr_window: index read before it landed");

  a_land_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      land_slot |-> outstanding_r[i_land.win] != '0
      && !landed_r[land_kind][i_land.win][i_land.entry[SLOT_ENTRY_W-1:0]])
  else $error("nh_csr_window: beat landed on an entry not waiting for one");

  for (genvar slot = 0; slot < WINDOW_SLOTS; slot++) begin : g_ring_checks
    for (genvar kind = 0; kind < KINDS; kind++) begin : g_kind
      a_used :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          used_r[kind][slot] <= SLOT_USED_W'(SLOT_BEATS)
          && SLOT_ENTRY_W'(used_r[kind][slot]) == write_ptr_r[kind][slot] - read_ptr_r[kind][slot])
      else $error("nh_csr_window: ring of slot %0d disagrees with its pointers", slot);
    end
  end

  a_no_open_after_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      item_take && item_bag && !row_take |-> !i_ending[i_item.bag.job])
  else $error("nh_csr_window: bag opened for a job that has ended");

  a_row_bag_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      item_take && item_bag && in_item.bag.update && !in_item.bag.row_bag |=> row_wait_r)
  else $error("nh_csr_window: gradient bag opened without its row bag behind it");

  a_row_bag_no_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pick_row && pick_bag.row_bag |-> pick_last && !pick_empty && !pick.read_idx
      && !pick.read_wgt && !pick_bag.short_bag)
  else $error("nh_csr_window: row bag issued other than as one token without a read");

  a_row_wait_holds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      row_wait_r && !row_take |=> row_wait_r && $stable(
      row_r
  ))
  else $error("nh_csr_window: waiting row bag changed before it opened");

  // A slot without bags holds no entry once it has drained, and no slot holds
  // a bag of a job past that job's end
  for (genvar slot = 0; slot < WINDOW_SLOTS; slot++) begin : g_free_checks
    a_empty_slot_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        queue_count_r[slot] == '0 && !drain_r[slot] |-> outstanding_r[slot] == '0
        && used_r[KIND_IDX][slot] == '0 && used_r[KIND_WGT][slot] == '0
        && landed_r[KIND_IDX][slot] == '0 && landed_r[KIND_WGT][slot] == '0)
    else $error("nh_csr_window: empty slot %0d still holds buffer entries", slot);

    for (genvar entry = 0; entry < 2; entry++) begin : g_entry
      a_eoj_no_bag :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          o_eoj && queue_count_r[slot] > 2'(entry) |-> queue_r[slot][entry].job != o_eoj_job)
      else $error("nh_csr_window: job ended with a bag still in slot %0d", slot);
    end
  end

  // Index lanes stay inside the beat for the head bag's index or code width,
  // and an open bag keeps its base until it closes
  for (genvar slot = 0; slot < WINDOW_SLOTS; slot++) begin : g_lane_checks
    a_idx_lane_in_beat :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        queue_count_r[slot] != '0 |-> idx_lane_r[slot] <= idx_lane_max[slot])
    else $error("nh_csr_window: index lane of slot %0d past the end of its beat", slot);

    a_delta_base_kept :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        queue_count_r[slot] != '0 && !pop[slot] |=> $stable(
        queue_r[slot][0].base
    ))
    else $error("nh_csr_window: base of the bag in slot %0d changed while it was open", slot);
  end

  // Bags poisoned by their job's end, counted as their last tokens leave. An
  // UPDATE can add the row bag that waits behind the last gradient bag.
  logic [NUM_JOB_SLOTS-1:0][CLOSE_COUNT_W-1:0] end_poisoned_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      end_poisoned_r <= '0;
    end else if (o_token_valid && i_token_ready) begin
      if (o_token.eoj) begin
        end_poisoned_r[o_token.job_slot] <= '0;
      end else if (o_token.last && o_token.poison && end_poisoned_r[o_token.job_slot] != '1) begin
        end_poisoned_r[o_token.job_slot] <= end_poisoned_r[o_token.job_slot] + 1'b1;
      end
    end
  end

  for (genvar job = 0; job < NUM_JOB_SLOTS; job++) begin : g_end_checks
    a_end_poisoned_bags :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        end_poisoned_r[job] <= CLOSE_COUNT_W'(2 * WINDOW_SLOTS + 1))
    else $error("nh_csr_window: job slot %0d poisoned more bags than the window holds", job);
  end

  a_one_pick :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {pick_eoj, pick_poison, pick_row}
  ))
  else $error("nh_csr_window: two picks in one cycle");

`endif

endmodule
