// Write stage of a cache bank. It holds the decision of the decide stage for
// one cycle and acts on it: the tag and LRU words go back to their RAMs, a
// miss or merge goes to nh_mshr, a hit reads the data RAM, and a lookup that
// cannot proceed goes to the replay FIFO. It also reports the lookup outcome
// for the counters, hint outcomes and tag or LRU errors.
module nh_cache_write
  import nh_pkg::*;
  import nh_secded_pkg::*;
  import nh_cache_pkg::*;
#(
    parameter int BANK = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    // Decision of the decide stage on its op
    input logic                   i_valid,
    input op_t                    i_op,
    input dec_kind_e              i_kind,
    input logic      [ WAY_W-1:0] i_way,
    input logic      [MSHR_W-1:0] i_mshr,
    input tag_set_t               i_write_tags,
    input logic      [ LRU_W-1:0] i_write_ages,
    input logic                   i_write_tag,
    input logic                   i_write_lru,
    input logic                   i_tag_single,
    input logic                   i_tag_double,
    input logic                   i_lru_single,
    input logic                   i_lru_double,

    // Tag and LRU RAM writes, with the reset walk
    input  logic                  i_init_active,
    input  logic [BANK_SET_W-1:0] i_init_set,
    output logic                  o_tag_we,
    output logic [BANK_SET_W-1:0] o_tag_waddr,
    output logic [ TAG_RAM_W-1:0] o_tag_wdata,
    input  logic [ TAG_RAM_W-1:0] i_tag_flip,
    output logic                  o_lru_we,
    output logic [BANK_SET_W-1:0] o_lru_waddr,
    output logic [LRU_CODE_W-1:0] o_lru_wdata,
    input  logic [LRU_CODE_W-1:0] i_lru_flip,

    // MSHR allocation, merge and error-fill tag updates
    input  logic        [       MSHR_W-1:0] i_alloc_idx,
    input  logic                            i_decide_take,
    input  logic                            i_refetch_take,
    input  logic        [SECTOR_ADDR_W-1:0] i_refetch_sector,
    input  logic        [   ROB_SLOT_W-1:0] i_refetch_slot,
    output logic                            o_alloc_take,
    output logic                            o_alloc_valid,
    output mshr_alloc_t                     o_alloc,
    output logic                            o_write_alloc,
    output logic                            o_merge_valid,
    output mshr_merge_t                     o_merge,
    input  logic                            i_merge_ok,
    output logic                            o_tagop_done,
    output logic        [       MSHR_W-1:0] o_tagop_done_mshr,
    output logic                            o_inv_done,

    // Lookups in this stage, and those that go around again
    output logic    o_lookup,
    output logic    o_replay_valid,
    output replay_t o_replay,

    // Hit read of the data RAM
    output logic                     o_read_valid,
    output logic [   BANK_SET_W-1:0] o_read_set,
    output logic [        WAY_W-1:0] o_read_way,
    output logic [SECTOR_ADDR_W-1:0] o_read_sector,
    output logic [   ROB_SLOT_W-1:0] o_read_slot,

    // Lookup outcome, hint outcome, tag and LRU errors
    output lookup_count_t       o_lookup_count,
    output logic                o_hint_outcome_valid,
    output hint_outcome_t       o_hint_outcome,
    output logic                o_event_valid,
    output err_event_t          o_event,
    output logic          [1:0] o_ecc_single,
    output logic          [1:0] o_ecc_double
);

  typedef struct packed {
    dec_kind_e kind;
    logic [BANK_SET_W-1:0] set;
    logic [WAY_W-1:0] way;
    logic [SECTOR_ADDR_W-1:0] sector;
    logic [ROB_SLOT_W-1:0] rob_slot;
    logic [MSHR_W-1:0] mshr;
    logic write_tag;
    logic write_lru;
    logic tag_double;
    logic lru_double;
    logic tag_single;
    logic lru_single;
    logic retry;
    logic last;
    logic [QUEUE_W-1:0] queue;
    logic [CACHE_WAYS-1:0] ways;
  } dec_t;

  dec_t s4_r;
  logic s4_valid_r;
  logic s4_lookup_r;
  logic unused_op;

  assign unused_op = ^{i_op.mshr, i_op.way};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s4_valid_r  <= 1'b0;
      s4_lookup_r <= 1'b0;
    end else begin
      s4_valid_r  <= i_kind != DEC_NONE;
      s4_lookup_r <= i_valid && i_op.kind == OP_LOOKUP;
    end
  end

  always_ff @(posedge i_clk) begin
    s4_r.kind <= i_kind;
    s4_r.set <= i_op.set;
    s4_r.way <= i_way;
    s4_r.sector <= i_op.sector;
    s4_r.rob_slot <= i_op.rob_slot;
    s4_r.mshr <= i_mshr;
    s4_r.write_tag <= i_write_tag;
    s4_r.write_lru <= i_write_lru;
    s4_r.tag_double <= i_tag_double;
    s4_r.lru_double <= i_lru_double;
    s4_r.tag_single <= i_tag_single;
    s4_r.lru_single <= i_lru_single;
    s4_r.retry <= i_op.retry;
    s4_r.last <= i_op.last;
    s4_r.queue <= i_op.queue;
    s4_r.ways <= i_op.ways;
  end

  assign o_lookup = s4_lookup_r;

  // ---------------------------------------------------------------------------
  // Tag and LRU words

  // Encode the forwarded words the write stage commits
  logic [ TAG_RAM_W-1:0] s4_tag_code;
  logic [LRU_CODE_W-1:0] s4_lru_code;

  for (genvar way = 0; way < CACHE_WAYS; way++) begin : g_tag_enc
    nh_secded_enc #(
        .DATA_W(TAG_ENTRY_W)
    ) u_enc (
        .i_data(i_write_tags[way]),
        .o_code(s4_tag_code[way*TAG_CODE_W+:TAG_CODE_W])
    );
  end

  nh_secded_enc #(
      .DATA_W(LRU_W)
  ) u_lru_enc (
      .i_data(i_write_ages),
      .o_code(s4_lru_code)
  );

  // Reset words: all ways invalid, ages in the reset order
  logic [ TAG_RAM_W-1:0] init_tag_code;
  logic [LRU_CODE_W-1:0] init_lru_code;

  for (genvar way = 0; way < CACHE_WAYS; way++) begin : g_init_enc
    nh_secded_enc #(
        .DATA_W(TAG_ENTRY_W)
    ) u_enc (
        .i_data('0),
        .o_code(init_tag_code[way*TAG_CODE_W+:TAG_CODE_W])
    );
  end

  nh_secded_enc #(
      .DATA_W(LRU_W)
  ) u_init_lru_enc (
      .i_data('0),
      .o_code(init_lru_code)
  );

  assign o_tag_we = i_init_active || (s4_valid_r && s4_r.write_tag);
  assign o_tag_waddr = i_init_active ? i_init_set : s4_r.set;
  assign o_tag_wdata = (i_init_active ? init_tag_code : s4_tag_code) ^ i_tag_flip;
  assign o_lru_we = i_init_active || (s4_valid_r && s4_r.write_lru);
  assign o_lru_waddr = i_init_active ? i_init_set : s4_r.set;
  assign o_lru_wdata = (i_init_active ? init_lru_code : s4_lru_code) ^ i_lru_flip;

  // ---------------------------------------------------------------------------
  // MSHR messages. A refetch takes its candidate and allocates it in the same
  // cycle, in one where neither the decide stage nor the write stage uses the
  // candidate port.

  assign o_write_alloc = s4_valid_r && s4_r.kind inside {DEC_ALLOC, DEC_BYPASS, DEC_FETCH};
  assign o_alloc_take = i_decide_take || i_refetch_take;
  assign o_alloc_valid = o_write_alloc || i_refetch_take;

  always_comb begin
    if (i_refetch_take) begin
      o_alloc.mshr = i_alloc_idx;
      o_alloc.sector = i_refetch_sector;
      o_alloc.way = '0;
      o_alloc.bypass = 1'b1;
      o_alloc.refetch = 1'b1;
      o_alloc.hint = 1'b0;
      o_alloc.rob_slot = i_refetch_slot;
    end else begin
      o_alloc.mshr = s4_r.mshr;
      o_alloc.sector = s4_r.sector;
      o_alloc.way = s4_r.way;
      o_alloc.bypass = s4_r.kind == DEC_BYPASS;
      o_alloc.refetch = 1'b0;
      o_alloc.hint = s4_r.kind == DEC_FETCH;
      o_alloc.rob_slot = s4_r.rob_slot;
    end
  end

  assign o_merge_valid = s4_valid_r && s4_r.kind == DEC_MERGE;
  assign o_merge.mshr = s4_r.mshr;
  assign o_merge.set = s4_r.set;
  assign o_merge.way = s4_r.way;
  assign o_merge.rob_slot = s4_r.rob_slot;

  assign o_tagop_done = s4_valid_r && s4_r.kind == DEC_TAG;
  assign o_tagop_done_mshr = s4_r.mshr;

  assign o_inv_done = s4_valid_r && s4_r.kind == DEC_INV && s4_r.last;

  // Lookups that go around again
  assign o_replay_valid = s4_valid_r && (s4_r.kind == DEC_REPLAY
      || (s4_r.kind == DEC_MERGE && !i_merge_ok));
  assign o_replay.sector = s4_r.sector;
  assign o_replay.rob_slot = s4_r.rob_slot;
  assign o_replay.retry = s4_r.retry;
  assign o_replay.queue = s4_r.queue;
  assign o_replay.ways = s4_r.ways;

  // Hit read
  assign o_read_valid = s4_valid_r && s4_r.kind == DEC_HIT;
  assign o_read_set = s4_r.set;
  assign o_read_way = s4_r.way;
  assign o_read_sector = s4_r.sector;
  assign o_read_slot = s4_r.rob_slot;

  // ---------------------------------------------------------------------------
  // Hit and miss counts. A lookup is counted once its outcome is final, so a
  // merge that nh_mshr refuses waits for its next pass, and the second read
  // after a data double error is not counted at all.

  logic          count_lookup;
  lookup_count_t lookup_count_nxt;
  lookup_count_t lookup_count_r;

  assign count_lookup = s4_lookup_r && !s4_r.retry;

  always_comb begin
    lookup_count_nxt.hit = count_lookup && s4_r.kind == DEC_HIT;
    lookup_count_nxt.miss = count_lookup && (s4_r.kind == DEC_ALLOC || s4_r.kind == DEC_BYPASS
        || (s4_r.kind == DEC_MERGE && i_merge_ok));
    lookup_count_nxt.queue = s4_r.queue;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lookup_count_r <= '0;
    end else begin
      lookup_count_r <= lookup_count_nxt;
    end
  end

  assign o_lookup_count = lookup_count_r;

  // Hint outcomes, one per hint
  assign o_hint_outcome_valid = s4_valid_r && s4_r.kind inside {DEC_PRESENT, DEC_FETCH, DEC_DROP};
  assign o_hint_outcome.present = s4_valid_r && s4_r.kind == DEC_PRESENT;
  assign o_hint_outcome.fetched = s4_valid_r && s4_r.kind == DEC_FETCH;
  assign o_hint_outcome.dropped = s4_valid_r && s4_r.kind == DEC_DROP;

  // Tag and LRU error events carry the sector of the lookup. A walk or tag op
  // has a zero sector, which gives the set's lowest sector.
  assign o_event_valid = s4_valid_r && (s4_r.tag_double || s4_r.lru_double);
  always_comb begin
    o_event = '0;
    o_event.reason = s4_r.tag_double ? ERR_CACHE_TAG_ECC : ERR_LRU_ECC;
    o_event.index = INDEX_W'({s4_r.sector[SECTOR_ADDR_W-1:SET_W], s4_r.set, 1'(BANK)});
  end

  // ECC counts of this cycle, LRU above tag
  assign o_ecc_single = {s4_valid_r && s4_r.lru_single, s4_valid_r && s4_r.tag_single};
  assign o_ecc_double = {s4_valid_r && s4_r.lru_double, s4_valid_r && s4_r.tag_double};

`ifndef SYNTHESIS
  a_count_one_outcome :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(o_lookup_count.hit && o_lookup_count.miss))
  else $error("nh_cache_bank: lookup counted as hit and miss");

  a_count_final :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_replay_valid |-> !lookup_count_nxt.hit && !lookup_count_nxt.miss)
  else $error("nh_cache_bank: lookup counted and sent round again");

  a_count_lookup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s4_lookup_r && !s4_r.retry && !o_replay_valid |-> lookup_count_nxt.hit
      || lookup_count_nxt.miss)
  else $error("nh_cache_bank: final lookup outcome not counted");

  a_hint_no_replay :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_hint_outcome_valid |-> !o_replay_valid && !o_read_valid && !o_merge_valid)
  else $error("nh_cache_bank: hint went round again, read data or merged");

  a_write_idle_in_walk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_init_active |-> !s4_valid_r)
  else $error("nh_cache_bank: pipeline busy during the reset walk");
`endif

endmodule
