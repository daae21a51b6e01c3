// Row cache of 512 sets x 8 ways x 64 bytes in two banks picked by set bit 0.
// Each bank looks up one sector a cycle and talks to nh_mshr for misses,
// merges, fills and error-fill tag updates. This level starts the walks,
// routes fill data by bank and merges error events and ECC counts. It also
// keeps the MSHR reserve of the prefetch hints for both banks.
module nh_cache
  import nh_pkg::*;
  import nh_cache_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Sector requests, one per bank
    input  logic        [CACHE_BANKS-1:0] i_req_valid,
    output logic        [CACHE_BANKS-1:0] o_req_ready,
    input  sector_req_t [CACHE_BANKS-1:0] i_req,

    // Prefetch hints, one per bank, and their outcomes
    input  logic          [CACHE_BANKS-1:0] i_hint_valid,
    output logic          [CACHE_BANKS-1:0] o_hint_ready,
    input  hint_req_t     [CACHE_BANKS-1:0] i_hint,
    output logic          [CACHE_BANKS-1:0] o_hint_outcome_valid,
    output hint_outcome_t [CACHE_BANKS-1:0] o_hint_outcome,

    // Hit data into the ROB
    output logic       [CACHE_BANKS-1:0] o_hit_valid,
    input  logic       [CACHE_BANKS-1:0] i_hit_ready,
    output rob_write_t [CACHE_BANKS-1:0] o_hit,

    // Invalidate
    input  logic     i_inv_valid,
    output logic     o_inv_ready,
    input  inv_req_t i_inv,
    output logic     o_inv_done,

    // Reset walk done
    output logic o_init_done,

    // MSHR allocation: a candidate per bank, taken at the decision, and the
    // registered count of free MSHRs
    input  logic        [       MSHR_W:0]             i_mshr_free,
    input  logic        [CACHE_BANKS-1:0]             i_alloc_ok,
    input  logic        [CACHE_BANKS-1:0][MSHR_W-1:0] i_alloc_idx,
    output logic        [CACHE_BANKS-1:0]             o_alloc_take,
    output logic        [CACHE_BANKS-1:0]             o_alloc_valid,
    output mshr_alloc_t [CACHE_BANKS-1:0]             o_alloc,

    // Refetches of data words with a double error, for AR a cycle before
    // their allocation
    output logic [CACHE_BANKS-1:0]                    o_refetch_ahead,
    output logic [CACHE_BANKS-1:0][SECTOR_ADDR_W-1:0] o_refetch_ahead_sector,

    // Merges into an MSHR, accepted or refused in the same cycle
    output logic        [CACHE_BANKS-1:0] o_merge_valid,
    output mshr_merge_t [CACHE_BANKS-1:0] o_merge,
    input  logic        [CACHE_BANKS-1:0] i_merge_ok,

    // Error-fill tag updates
    input  logic    [CACHE_BANKS-1:0]             i_tagop_valid,
    output logic    [CACHE_BANKS-1:0]             o_tagop_ready,
    input  tag_op_t [CACHE_BANKS-1:0]             i_tagop,
    output logic    [CACHE_BANKS-1:0]             o_tagop_done,
    output logic    [CACHE_BANKS-1:0][MSHR_W-1:0] o_tagop_done_mshr,

    // Fill data per read port, and fills landed in the data RAMs
    input  logic        [    NUM_READ_PORTS-1:0]             i_fill_wr_valid,
    output logic        [    NUM_READ_PORTS-1:0]             o_fill_wr_ready,
    input  fill_write_t [    NUM_READ_PORTS-1:0]             i_fill_wr,
    output logic        [CACHE_BANKS*HALVES-1:0]             o_landed_valid,
    output logic        [CACHE_BANKS*HALVES-1:0][MSHR_W-1:0] o_landed_mshr,

    // Demand lookup outcomes, one per bank, for the hit and miss counters
    output lookup_count_t [CACHE_BANKS-1:0] o_lookup_count,

    // Errors and ECC (tag, LRU, data)
    output logic              o_err_valid,
    input  logic              i_err_ready,
    output err_event_t        o_err_event,
    output ecc_count_t        o_ecc_count_tag,
    output ecc_count_t        o_ecc_count_lru,
    output ecc_count_t        o_ecc_count_data,
    input  ecc_inject_t       i_ecc_inject,
    output logic        [2:0] o_ecc_inject_done
);

  // Injection widths, rounded up to a power of two so that the low bits of
  // the bit position address the word and anything past it flips nothing
  localparam int TAG_FLIP_W = 1 << $clog2(TAG_RAM_W);
  localparam int LRU_FLIP_W = 1 << $clog2(LRU_CODE_W);
  localparam int DATA_FLIP_W = 1 << $clog2(DATA_CODE_W);

  logic       [CACHE_BANKS-1:0]                     bank_inv_done;
  logic       [CACHE_BANKS-1:0]                     bank_init_done;
  logic       [CACHE_BANKS-1:0]                     bank_err_valid;
  logic       [CACHE_BANKS-1:0]                     bank_err_ready;
  err_event_t [CACHE_BANKS-1:0]                     bank_err_event;
  logic       [CACHE_BANKS-1:0][               2:0] bank_single;
  logic       [CACHE_BANKS-1:0][               2:0] bank_double;
  logic       [CACHE_BANKS-1:0]                     bank_tag_we;
  logic       [CACHE_BANKS-1:0]                     bank_lru_we;
  logic       [CACHE_BANKS-1:0]                     bank_data_we;
  logic       [CACHE_BANKS-1:0][NUM_READ_PORTS-1:0] bank_fill_valid;
  logic       [CACHE_BANKS-1:0][NUM_READ_PORTS-1:0] bank_fill_ready;
  logic       [ TAG_FLIP_W-1:0]                     tag_flip;
  logic       [ LRU_FLIP_W-1:0]                     lru_flip;
  logic       [DATA_FLIP_W-1:0]                     data_flip;
  logic                                             inv_start;

  // Walks
  logic                                             inv_busy_r;
  logic       [CACHE_BANKS-1:0]                     inv_bank_done_r;

  assign o_init_done = &bank_init_done;
  assign o_inv_ready = o_init_done && !inv_busy_r;
  assign inv_start   = i_inv_valid && o_inv_ready;
  assign o_inv_done  = inv_busy_r && &(inv_bank_done_r | bank_inv_done);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inv_busy_r <= 1'b0;
      inv_bank_done_r <= '0;
    end else if (inv_start) begin
      inv_busy_r <= 1'b1;
      inv_bank_done_r <= '0;
    end else if (o_inv_done) begin
      inv_busy_r <= 1'b0;
      inv_bank_done_r <= '0;
    end else begin
      inv_bank_done_r <= inv_bank_done_r | bank_inv_done;
    end
  end

  // Hint reserve. A hint decided in cycle C allocates only while at least
  // PF_RESERVE + 1 MSHRs are free after every allocation decided before C.
  // i_mshr_free in C - 1 counts the free vector of C - 2, so the takes of
  // C - 2 and C - 1 come off it. We compare a cycle ahead against each take
  // count C - 1 can have and pick with the registered count in C, which keeps
  // the subtract off the decide stage. Frees of the last two cycles are not
  // counted yet, so a hint is only ever dropped early, never late.
  //
  // When both banks decide a hint in one cycle, bank 1 counts the bank 0 hint
  // as taken whatever it turns out to be. A same-cycle demand miss counts as
  // after the hint, since demand may take the reserve.
  localparam int TAKE_W = $clog2(CACHE_BANKS + 1);
  localparam int ROOM_CASES = CACHE_BANKS + 2;

  logic [     TAKE_W-1:0] take_count;
  logic [     TAKE_W-1:0] take_count_r;
  logic [ ROOM_CASES-1:0] room_nxt;
  logic [ ROOM_CASES-1:0] room_r;
  logic [CACHE_BANKS-1:0] hint_deciding;
  logic [CACHE_BANKS-1:0] hint_room;

  always_comb begin
    take_count = '0;
    for (int bank = 0; bank < CACHE_BANKS; bank++) begin
      take_count = take_count + TAKE_W'(o_alloc_take[bank]);
    end
    for (int taken = 0; taken < ROOM_CASES; taken++) begin
      room_nxt[taken] = int'(i_mshr_free) >= PF_RESERVE + 1 + taken + int'(take_count_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      take_count_r <= '0;
      room_r <= '0;
    end else begin
      take_count_r <= take_count;
      room_r <= room_nxt;
    end
  end

  assign hint_room[0] = room_r[take_count_r];
  assign hint_room[1] = room_r[take_count_r+TAKE_W'(&hint_deciding)];

  // Fill data goes to the bank of its set
  always_comb begin
    for (int bank = 0; bank < CACHE_BANKS; bank++) begin
      for (int port = 0; port < NUM_READ_PORTS; port++) begin
        bank_fill_valid[bank][port] = i_fill_wr_valid[port] && i_fill_wr[port].set[0] == 1'(bank);
      end
    end
    for (int port = 0; port < NUM_READ_PORTS; port++) begin
      o_fill_wr_ready[port] = bank_fill_ready[i_fill_wr[port].set[0]][port];
    end
  end

  // Banks
  for (genvar bank = 0; bank < CACHE_BANKS; bank++) begin : g_bank
    logic [  TAG_RAM_W-1:0] bank_tag_flip;
    logic [ LRU_CODE_W-1:0] bank_lru_flip;
    logic [DATA_CODE_W-1:0] bank_data_flip;

    // Bank 0 takes an injection when both write in the same cycle
    if (bank == 0) begin : g_first
      assign bank_tag_flip  = tag_flip[TAG_RAM_W-1:0];
      assign bank_lru_flip  = lru_flip[LRU_CODE_W-1:0];
      assign bank_data_flip = data_flip[DATA_CODE_W-1:0];
    end else begin : g_second
      assign bank_tag_flip  = bank_tag_we[0] ? '0 : tag_flip[TAG_RAM_W-1:0];
      assign bank_lru_flip  = bank_lru_we[0] ? '0 : lru_flip[LRU_CODE_W-1:0];
      assign bank_data_flip = bank_data_we[0] ? '0 : data_flip[DATA_CODE_W-1:0];
    end

    nh_cache_bank #(
        .BANK(bank)
    ) u_bank (
        .i_clk,
        .i_rst_n,
        .i_req_valid           (i_req_valid[bank]),
        .o_req_ready           (o_req_ready[bank]),
        .i_req                 (i_req[bank]),
        .i_hint_valid          (i_hint_valid[bank]),
        .o_hint_ready          (o_hint_ready[bank]),
        .i_hint                (i_hint[bank]),
        .o_hint_deciding       (hint_deciding[bank]),
        .i_hint_room           (hint_room[bank]),
        .o_hint_outcome_valid  (o_hint_outcome_valid[bank]),
        .o_hint_outcome        (o_hint_outcome[bank]),
        .o_hit_valid           (o_hit_valid[bank]),
        .i_hit_ready           (i_hit_ready[bank]),
        .o_hit                 (o_hit[bank]),
        .i_inv_start           (inv_start),
        .i_inv                 (i_inv),
        .o_inv_done            (bank_inv_done[bank]),
        .o_init_done           (bank_init_done[bank]),
        .i_alloc_ok            (i_alloc_ok[bank]),
        .i_alloc_idx           (i_alloc_idx[bank]),
        .o_alloc_take          (o_alloc_take[bank]),
        .o_alloc_valid         (o_alloc_valid[bank]),
        .o_alloc               (o_alloc[bank]),
        .o_merge_valid         (o_merge_valid[bank]),
        .o_merge               (o_merge[bank]),
        .i_merge_ok            (i_merge_ok[bank]),
        .i_tagop_valid         (i_tagop_valid[bank]),
        .o_tagop_ready         (o_tagop_ready[bank]),
        .i_tagop               (i_tagop[bank]),
        .o_tagop_done          (o_tagop_done[bank]),
        .o_tagop_done_mshr     (o_tagop_done_mshr[bank]),
        .o_refetch_ahead       (o_refetch_ahead[bank]),
        .o_refetch_ahead_sector(o_refetch_ahead_sector[bank]),
        .i_fill_valid          (bank_fill_valid[bank]),
        .o_fill_ready          (bank_fill_ready[bank]),
        .i_fill                (i_fill_wr),
        .o_landed_valid        (o_landed_valid[bank*HALVES+:HALVES]),
        .o_landed_mshr         (o_landed_mshr[bank*HALVES+:HALVES]),
        .o_lookup_count        (o_lookup_count[bank]),
        .o_err_valid           (bank_err_valid[bank]),
        .i_err_ready           (bank_err_ready[bank]),
        .o_err_event           (bank_err_event[bank]),
        .o_ecc_single          (bank_single[bank]),
        .o_ecc_double          (bank_double[bank]),
        .o_tag_we              (bank_tag_we[bank]),
        .i_tag_flip            (bank_tag_flip),
        .o_lru_we              (bank_lru_we[bank]),
        .i_lru_flip            (bank_lru_flip),
        .o_data_we             (bank_data_we[bank]),
        .i_data_flip           (bank_data_flip)
    );
  end

  // Error events, banks in turn
  logic err_turn_r;
  logic err_pick;

  assign err_pick = bank_err_valid[1] && (!bank_err_valid[0] || err_turn_r);
  assign o_err_valid = |bank_err_valid;
  assign o_err_event = bank_err_event[err_pick];
  assign bank_err_ready[0] = i_err_ready && !err_pick;
  assign bank_err_ready[1] = i_err_ready && err_pick;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_turn_r <= 1'b0;
    end else if (o_err_valid && i_err_ready && &bank_err_valid) begin
      err_turn_r <= !err_pick;
    end
  end

  // ECC counts, both banks added. The counts are registered here because
  // the data decode reaches them in the same cycle, and a counter loses
  // nothing by a cycle of delay.
  ecc_count_t count_tag_nxt;
  ecc_count_t count_lru_nxt;
  ecc_count_t count_data_nxt;
  ecc_count_t count_tag_r;
  ecc_count_t count_lru_r;
  ecc_count_t count_data_r;

  always_comb begin
    count_tag_nxt.single  = 2'(bank_single[0][0]) + 2'(bank_single[1][0]);
    count_tag_nxt.double  = 2'(bank_double[0][0]) + 2'(bank_double[1][0]);
    count_lru_nxt.single  = 2'(bank_single[0][1]) + 2'(bank_single[1][1]);
    count_lru_nxt.double  = 2'(bank_double[0][1]) + 2'(bank_double[1][1]);
    count_data_nxt.single = 2'(bank_single[0][2]) + 2'(bank_single[1][2]);
    count_data_nxt.double = 2'(bank_double[0][2]) + 2'(bank_double[1][2]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_tag_r  <= '0;
      count_lru_r  <= '0;
      count_data_r <= '0;
    end else begin
      count_tag_r  <= count_tag_nxt;
      count_lru_r  <= count_lru_nxt;
      count_data_r <= count_data_nxt;
    end
  end

  assign o_ecc_count_tag  = count_tag_r;
  assign o_ecc_count_lru  = count_lru_r;
  assign o_ecc_count_data = count_data_r;

  // Error injection, one flip on the next write of each RAM
  nh_ecc_inject #(
      .WIDTH(TAG_FLIP_W)
  ) u_inject_tag (
      .i_clk,
      .i_rst_n,
      .i_arm   (i_ecc_inject.arm[RAM_TAG]),
      .i_double(i_ecc_inject.double),
      .i_bit   (i_ecc_inject.bit_pos),
      .i_we    (|bank_tag_we),
      .o_flip  (tag_flip),
      .o_done  (o_ecc_inject_done[0])
  );

  nh_ecc_inject #(
      .WIDTH(LRU_FLIP_W)
  ) u_inject_lru (
      .i_clk,
      .i_rst_n,
      .i_arm   (i_ecc_inject.arm[RAM_LRU]),
      .i_double(i_ecc_inject.double),
      .i_bit   (i_ecc_inject.bit_pos),
      .i_we    (|bank_lru_we),
      .o_flip  (lru_flip),
      .o_done  (o_ecc_inject_done[1])
  );

  nh_ecc_inject #(
      .WIDTH(DATA_FLIP_W)
  ) u_inject_data (
      .i_clk,
      .i_rst_n,
      .i_arm   (i_ecc_inject.arm[RAM_DATA]),
      .i_double(i_ecc_inject.double),
      .i_bit   (i_ecc_inject.bit_pos),
      .i_we    (|bank_data_we),
      .o_flip  (data_flip),
      .o_done  (o_ecc_inject_done[2])
  );

  if (TAG_FLIP_W > TAG_RAM_W) begin : g_tag_spare
    logic [TAG_FLIP_W-TAG_RAM_W-1:0] unused_tag_flip;
    assign unused_tag_flip = tag_flip[TAG_FLIP_W-1:TAG_RAM_W];
  end

  if (LRU_FLIP_W > LRU_CODE_W) begin : g_lru_spare
    logic [LRU_FLIP_W-LRU_CODE_W-1:0] unused_lru_flip;
    assign unused_lru_flip = lru_flip[LRU_FLIP_W-1:LRU_CODE_W];
  end

  if (DATA_FLIP_W > DATA_CODE_W) begin : g_data_spare
    logic [DATA_FLIP_W-DATA_CODE_W-1:0] unused_data_flip;
    assign unused_data_flip = data_flip[DATA_FLIP_W-1:DATA_CODE_W];
  end

`ifndef SYNTHESIS
  a_inv_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_inv_valid && !o_inv_ready |=> i_inv_valid && $stable(
      i_inv
  ))
  else $error("nh_cache: invalidate command changed while waiting");

  a_err_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_err_valid && !i_err_ready |=> o_err_valid)
  else $error("nh_cache: error event withdrawn");

  // Hint reserve
  logic [TAKE_W-1:0] sva_fetch_count;

  always_comb begin
    sva_fetch_count = '0;
    for (int bank = 0; bank < CACHE_BANKS; bank++) begin
      sva_fetch_count = sva_fetch_count + TAKE_W'(o_hint_outcome_valid[bank]
          && o_hint_outcome[bank].fetched);
    end
  end

  // The hints of one cycle in bank order, the last one's own take included
  a_hint_reserve :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sva_fetch_count != '0 |-> $past(
      int'(i_mshr_free) - int'(take_count_r)
  ) - int'(sva_fetch_count) >= PF_RESERVE)
  else $error("nh_cache: hint allocation left fewer than PF_RESERVE MSHRs free");

  a_no_inv_before_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) inv_start |-> o_init_done)
  else $error("nh_cache: invalidate before the reset walk ended");
`endif

endmodule
