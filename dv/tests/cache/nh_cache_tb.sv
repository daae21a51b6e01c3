// nh_cache and nh_mshr wired together, with flat ports for the cocotb bench
module nh_cache_tb
  import nh_pkg::*;
  import nh_cache_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Sector requests
    input  logic [              1:0] req_valid,
    output logic [              1:0] req_ready,
    input  logic [SECTOR_ADDR_W-1:0] req_sector0,
    input  logic [SECTOR_ADDR_W-1:0] req_sector1,
    input  logic [   ROB_SLOT_W-1:0] req_slot0,
    input  logic [   ROB_SLOT_W-1:0] req_slot1,
    input  logic [      QUEUE_W-1:0] req_queue0,
    input  logic [      QUEUE_W-1:0] req_queue1,
    input  logic [   CACHE_WAYS-1:0] req_ways0,
    input  logic [   CACHE_WAYS-1:0] req_ways1,

    // ROB writes: hits of bank 0 and 1, fills of port 0 and 1
    output logic [           3:0] rob_valid,
    input  logic [           3:0] rob_ready,
    output logic [ROB_SLOT_W-1:0] rob_slot0,
    output logic [ROB_SLOT_W-1:0] rob_slot1,
    output logic [ROB_SLOT_W-1:0] rob_slot2,
    output logic [ROB_SLOT_W-1:0] rob_slot3,
    output logic [  SECTOR_W-1:0] rob_data0,
    output logic [  SECTOR_W-1:0] rob_data1,
    output logic [  SECTOR_W-1:0] rob_data2,
    output logic [  SECTOR_W-1:0] rob_data3,
    output logic [           1:0] rob_err0,
    output logic [           1:0] rob_err1,
    output logic [           1:0] rob_err2,
    output logic [           1:0] rob_err3,

    // Read ports
    output logic [            1:0] arvalid,
    input  logic [            1:0] arready,
    output logic [  READ_ID_W-1:0] arid0,
    output logic [  READ_ID_W-1:0] arid1,
    output logic [     ADDR_W-1:0] araddr0,
    output logic [     ADDR_W-1:0] araddr1,
    input  logic [            1:0] rvalid,
    output logic [            1:0] rready,
    input  logic [  READ_ID_W-1:0] rid0,
    input  logic [  READ_ID_W-1:0] rid1,
    input  logic [READ_DATA_W-1:0] rdata0,
    input  logic [READ_DATA_W-1:0] rdata1,
    input  logic [            1:0] rresp0,
    input  logic [            1:0] rresp1,
    input  logic [            1:0] rlast,
    input  logic [     WDOG_W-1:0] wdog0,
    input  logic [     WDOG_W-1:0] wdog1,

    // Invalidate and reset walk
    input  logic                     inv_valid,
    output logic                     inv_ready,
    input  logic                     inv_all,
    input  logic [SECTOR_ADDR_W-1:0] inv_start,
    input  logic [SECTOR_ADDR_W-1:0] inv_limit,
    output logic                     inv_done,
    output logic                     init_done,

    // Errors and ECC
    output logic [          1:0] err_valid,
    input  logic [          1:0] err_ready,
    output logic [          4:0] err_reason0,
    output logic [          4:0] err_reason1,
    output logic [  INDEX_W-1:0] err_index0,
    output logic [  INDEX_W-1:0] err_index1,
    output logic [  QUEUE_W-1:0] err_queue1,
    output logic [JOB_TAG_W-1:0] err_tag1,
    output logic [    BAG_W-1:0] err_bag1,
    output logic [  TABLE_W-1:0] err_table1,
    output logic [          1:0] ecc_tag_single,
    output logic [          1:0] ecc_tag_double,
    output logic [          1:0] ecc_lru_single,
    output logic [          1:0] ecc_lru_double,
    output logic [          1:0] ecc_data_single,
    output logic [          1:0] ecc_data_double,
    input  logic [ NUM_RAMS-1:0] inject_arm,
    input  logic                 inject_double,
    input  logic [         10:0] inject_bit,
    output logic [          2:0] inject_done,

    // MSHRs not free, and candidates held for allocation
    output logic [8:0] mshr_busy,
    output logic [7:0] mshr_reserved,

    // Allocations with their read port, and ports marked blocked
    output logic [1:0] mshr_alloc,
    output logic [1:0] mshr_alloc_port,
    output logic [1:0] port_blocked,

    // Merges offered to nh_mshr and accepted, fill writes, error-fill tag updates
    output logic [               1:0]            merge_offer,
    output logic [               1:0]            merge_accept,
    output logic [               1:0]            fill_write,
    output logic [NUM_READ_PORTS-1:0][SET_W-1:0] fill_set,
    output logic [NUM_READ_PORTS-1:0][WAY_W-1:0] fill_way,
    output logic [               1:0]            tag_update,

    // What each bank's allocation asks of nh_mshr
    output logic [   CACHE_BANKS-1:0][        WAY_W-1:0] alloc_way,
    output logic [   CACHE_BANKS-1:0]                    alloc_bypass,
    output logic [   CACHE_BANKS-1:0]                    alloc_refetch,
    output logic [   CACHE_BANKS-1:0][   ROB_SLOT_W-1:0] alloc_slot,
    output logic [   CACHE_BANKS-1:0][       MSHR_W-1:0] alloc_mshr,
    output logic [   CACHE_BANKS-1:0][SECTOR_ADDR_W-1:0] alloc_sector,
    output logic [   CACHE_BANKS-1:0]                    alloc_hint,
    output logic [   CACHE_BANKS-1:0][       MSHR_W-1:0] merge_mshr,
    output logic [   CACHE_BANKS-1:0][       MSHR_W-1:0] tag_update_mshr,
    output logic [NUM_READ_PORTS-1:0][       MSHR_W-1:0] fill_mshr,

    // Hint lookups per bank, their outcomes, and the running command
    input  logic [              1:0] hint_valid,
    output logic [              1:0] hint_ready,
    input  logic [SECTOR_ADDR_W-1:0] hint_sector0,
    input  logic [SECTOR_ADDR_W-1:0] hint_sector1,
    input  logic [      QUEUE_W-1:0] hint_queue0,
    input  logic [      QUEUE_W-1:0] hint_queue1,
    input  logic [   CACHE_WAYS-1:0] hint_ways0,
    input  logic [   CACHE_WAYS-1:0] hint_ways1,
    output logic [              1:0] hint_outcome_valid,
    output logic [              1:0] hint_present,
    output logic [              1:0] hint_fetched,
    output logic [              1:0] hint_dropped,
    input  logic [      QUEUE_W-1:0] pf_queue,
    input  logic [    JOB_TAG_W-1:0] pf_tag,
    input  logic [      TABLE_W-1:0] pf_table,
    output logic [         MSHR_W:0] free_count,
    output logic [     PF_END_W-1:0] hint_end,

    // Lookup outcomes per bank, for the queue counters
    output logic [        1:0] count_hit,
    output logic [        1:0] count_miss,
    output logic [QUEUE_W-1:0] count_queue0,
    output logic [QUEUE_W-1:0] count_queue1,

    // Decide stage and victim choice of each bank, read from inside nh_cache
    output logic [CACHE_BANKS-1:0]                    dec_valid,
    output logic [CACHE_BANKS-1:0]                    dec_lookup,
    output logic [CACHE_BANKS-1:0]                    dec_retry,
    output logic [CACHE_BANKS-1:0][              3:0] dec_kind,
    output logic [CACHE_BANKS-1:0][        WAY_W-1:0] dec_way,
    output logic [CACHE_BANKS-1:0][SECTOR_ADDR_W-1:0] dec_sector,
    output logic [CACHE_BANKS-1:0][   ROB_SLOT_W-1:0] dec_slot,
    output logic [CACHE_BANKS-1:0][   CACHE_WAYS-1:0] dec_ways,
    output logic [CACHE_BANKS-1:0][   CACHE_WAYS-1:0] dec_tag_double,
    output logic [CACHE_BANKS-1:0]                    dec_lru_double,
    output logic [CACHE_BANKS-1:0][   CACHE_WAYS-1:0] victim_allowed,
    output logic [CACHE_BANKS-1:0][   CACHE_WAYS-1:0] victim_valid,
    output logic [CACHE_BANKS-1:0][   CACHE_WAYS-1:0] victim_filling,
    output logic [CACHE_BANKS-1:0][        LRU_W-1:0] victim_ages,
    output logic [CACHE_BANKS-1:0]                    victim_found,
    output logic [CACHE_BANKS-1:0][        WAY_W-1:0] victim_way,
    output logic [CACHE_BANKS-1:0][   CACHE_WAYS-1:0] victim_onehot
);

  sector_req_t   [       CACHE_BANKS-1:0]             req;
  logic          [       CACHE_BANKS-1:0]             hit_valid;
  logic          [       CACHE_BANKS-1:0]             hit_ready;
  rob_write_t    [       CACHE_BANKS-1:0]             hit;
  logic          [    NUM_READ_PORTS-1:0]             fill_valid;
  logic          [    NUM_READ_PORTS-1:0]             fill_ready;
  rob_write_t    [    NUM_READ_PORTS-1:0]             fill;
  inv_req_t                                           inv;
  err_event_t                                         cache_err;
  err_event_t                                         mshr_err;
  ecc_count_t                                         count_tag;
  ecc_count_t                                         count_lru;
  ecc_count_t                                         count_data;
  ecc_inject_t                                        inject;
  lookup_count_t [       CACHE_BANKS-1:0]             lookup_count;
  hint_req_t     [       CACHE_BANKS-1:0]             hint;
  hint_outcome_t [       CACHE_BANKS-1:0]             hint_outcome;
  pf_ctx_t                                            pf_ctx;
  logic          [              MSHR_W:0]             mshr_free;

  logic          [       CACHE_BANKS-1:0]             alloc_ok;
  logic          [       CACHE_BANKS-1:0][MSHR_W-1:0] alloc_idx;
  logic          [       CACHE_BANKS-1:0]             alloc_take;
  logic          [       CACHE_BANKS-1:0]             alloc_valid;
  mshr_alloc_t   [       CACHE_BANKS-1:0]             alloc;
  logic          [       CACHE_BANKS-1:0]                    refetch_ahead;
  logic          [       CACHE_BANKS-1:0][SECTOR_ADDR_W-1:0] refetch_ahead_sector;
  logic          [       CACHE_BANKS-1:0]             merge_valid;
  mshr_merge_t   [       CACHE_BANKS-1:0]             merge;
  logic          [       CACHE_BANKS-1:0]             merge_ok;
  logic          [       CACHE_BANKS-1:0]             tagop_valid;
  logic          [       CACHE_BANKS-1:0]             tagop_ready;
  tag_op_t       [       CACHE_BANKS-1:0]             tagop;
  logic          [       CACHE_BANKS-1:0]             tagop_done;
  logic          [       CACHE_BANKS-1:0][MSHR_W-1:0] tagop_done_mshr;
  logic          [    NUM_READ_PORTS-1:0]             fill_wr_valid;
  logic          [    NUM_READ_PORTS-1:0]             fill_wr_ready;
  fill_write_t   [    NUM_READ_PORTS-1:0]             fill_wr;
  logic          [CACHE_BANKS*HALVES-1:0]             landed_valid;
  logic          [CACHE_BANKS*HALVES-1:0][MSHR_W-1:0] landed_mshr;

  assign req[0] = '{sector: req_sector0, rob_slot: req_slot0, queue: req_queue0, ways: req_ways0};
  assign req[1] = '{sector: req_sector1, rob_slot: req_slot1, queue: req_queue1, ways: req_ways1};
  assign inv = '{all: inv_all, start: inv_start, limit: inv_limit};
  assign inject = '{arm: inject_arm, double: inject_double, bit_pos: inject_bit};
  assign hint[0] = '{sector: hint_sector0, queue: hint_queue0, ways: hint_ways0};
  assign hint[1] = '{sector: hint_sector1, queue: hint_queue1, ways: hint_ways1};

  // Only the record fields of the running command matter to nh_mshr
  always_comb begin
    pf_ctx = '0;
    pf_ctx.queue = pf_queue;
    pf_ctx.tag = pf_tag;
    pf_ctx.table_id = pf_table;
  end

  nh_cache u_cache (
      .i_clk,
      .i_rst_n,
      .i_req_valid         (req_valid),
      .o_req_ready         (req_ready),
      .i_req               (req),
      .i_hint_valid        (hint_valid),
      .o_hint_ready        (hint_ready),
      .i_hint              (hint),
      .o_hint_outcome_valid(hint_outcome_valid),
      .o_hint_outcome      (hint_outcome),
      .i_mshr_free         (mshr_free),
      .o_hit_valid         (hit_valid),
      .i_hit_ready         (hit_ready),
      .o_hit               (hit),
      .i_inv_valid         (inv_valid),
      .o_inv_ready         (inv_ready),
      .i_inv               (inv),
      .o_inv_done          (inv_done),
      .o_init_done         (init_done),
      .i_alloc_ok          (alloc_ok),
      .i_alloc_idx         (alloc_idx),
      .o_alloc_take        (alloc_take),
      .o_alloc_valid       (alloc_valid),
      .o_alloc             (alloc),
      .o_refetch_ahead     (refetch_ahead),
      .o_refetch_ahead_sector(refetch_ahead_sector),
      .o_merge_valid       (merge_valid),
      .o_merge             (merge),
      .i_merge_ok          (merge_ok),
      .i_tagop_valid       (tagop_valid),
      .o_tagop_ready       (tagop_ready),
      .i_tagop             (tagop),
      .o_tagop_done        (tagop_done),
      .o_tagop_done_mshr   (tagop_done_mshr),
      .i_fill_wr_valid     (fill_wr_valid),
      .o_fill_wr_ready     (fill_wr_ready),
      .i_fill_wr           (fill_wr),
      .o_landed_valid      (landed_valid),
      .o_landed_mshr       (landed_mshr),
      .o_err_valid         (err_valid[0]),
      .i_err_ready         (err_ready[0]),
      .o_err_event         (cache_err),
      .o_ecc_count_tag     (count_tag),
      .o_ecc_count_lru     (count_lru),
      .o_ecc_count_data    (count_data),
      .i_ecc_inject        (inject),
      .o_ecc_inject_done   (inject_done),
      .o_lookup_count      (lookup_count)
  );

  nh_mshr u_mshr (
      .i_clk,
      .i_rst_n,
      .o_m_rd_arvalid   (arvalid),
      .i_m_rd_arready   (arready),
      .o_m_rd_arid      ({arid1, arid0}),
      .o_m_rd_araddr    ({araddr1, araddr0}),
      .i_m_rd_rvalid    (rvalid),
      .o_m_rd_rready    (rready),
      .i_m_rd_rid       ({rid1, rid0}),
      .i_m_rd_rdata     ({rdata1, rdata0}),
      .i_m_rd_rresp     ({rresp1, rresp0}),
      .i_m_rd_rlast     (rlast),
      .i_wdog_read      ({wdog1, wdog0}),
      .o_fill_valid     (fill_valid),
      .i_fill_ready     (fill_ready),
      .o_fill           (fill),
      .o_alloc_ok       (alloc_ok),
      .o_alloc_idx      (alloc_idx),
      .i_alloc_take     (alloc_take),
      .i_alloc_valid    (alloc_valid),
      .i_alloc          (alloc),
      .i_refetch_ahead  (refetch_ahead),
      .i_refetch_ahead_sector(refetch_ahead_sector),
      .i_merge_valid    (merge_valid),
      .i_merge          (merge),
      .o_merge_ok       (merge_ok),
      .o_tagop_valid    (tagop_valid),
      .i_tagop_ready    (tagop_ready),
      .o_tagop          (tagop),
      .i_tagop_done     (tagop_done),
      .i_tagop_done_mshr(tagop_done_mshr),
      .o_fill_wr_valid  (fill_wr_valid),
      .i_fill_wr_ready  (fill_wr_ready),
      .o_fill_wr        (fill_wr),
      .i_landed_valid   (landed_valid),
      .i_landed_mshr    (landed_mshr),
      .o_err_valid      (err_valid[1]),
      .i_err_ready      (err_ready[1]),
      .o_err_event      (mshr_err),
      .i_pf_ctx         (pf_ctx),
      .o_free_count     (mshr_free),
      .o_hint_end       (hint_end)
  );

  // ROB write ports in the order of the top level
  assign rob_valid = {fill_valid, hit_valid};
  assign {fill_ready, hit_ready} = rob_ready;
  assign rob_slot0 = hit[0].slot;
  assign rob_slot1 = hit[1].slot;
  assign rob_slot2 = fill[0].slot;
  assign rob_slot3 = fill[1].slot;
  assign rob_data0 = hit[0].data;
  assign rob_data1 = hit[1].data;
  assign rob_data2 = fill[0].data;
  assign rob_data3 = fill[1].data;
  assign rob_err0 = hit[0].err;
  assign rob_err1 = hit[1].err;
  assign rob_err2 = fill[0].err;
  assign rob_err3 = fill[1].err;

  assign err_reason0 = cache_err.reason;
  assign err_reason1 = mshr_err.reason;
  assign err_index0 = cache_err.index;
  assign err_index1 = mshr_err.index;
  assign err_queue1 = mshr_err.queue;
  assign err_tag1 = mshr_err.job_tag;
  assign err_bag1 = mshr_err.bag;
  assign err_table1 = mshr_err.table_id;

  assign ecc_tag_single = count_tag.single;
  assign ecc_tag_double = count_tag.double;
  assign ecc_lru_single = count_lru.single;
  assign ecc_lru_double = count_lru.double;
  assign ecc_data_single = count_data.single;
  assign ecc_data_double = count_data.double;

  assign mshr_alloc = alloc_valid;
  assign mshr_alloc_port = u_mshr.alloc_port;
  assign port_blocked = u_mshr.ar_blocked;

  // Busy and reserved MSHRs, read from inside nh_mshr
  always_comb begin
    mshr_busy = '0;
    mshr_reserved = '0;
    for (int mshr = 0; mshr < NUM_MSHRS; mshr++) begin
      mshr_busy += 9'(u_mshr.state_r[mshr] != 3'd0 || u_mshr.on_ar_r[mshr]);
      mshr_reserved += 8'(u_mshr.reserved_r[mshr]);
    end
  end

  assign merge_offer  = merge_valid;
  assign merge_accept = merge_valid & merge_ok;
  assign fill_write   = fill_wr_valid & fill_wr_ready;
  assign tag_update   = tagop_valid & tagop_ready;
  always_comb begin
    for (int port = 0; port < NUM_READ_PORTS; port++) begin
      fill_set[port] = fill_wr[port].set;
      fill_way[port] = fill_wr[port].way;
    end
    for (int bank = 0; bank < CACHE_BANKS; bank++) begin
      alloc_way[bank] = alloc[bank].way;
      alloc_bypass[bank] = alloc[bank].bypass;
      alloc_refetch[bank] = alloc[bank].refetch;
      alloc_slot[bank] = alloc[bank].rob_slot;
      alloc_mshr[bank] = alloc[bank].mshr;
      alloc_sector[bank] = alloc[bank].sector;
      alloc_hint[bank] = alloc[bank].hint;
      merge_mshr[bank] = merge[bank].mshr;
      tag_update_mshr[bank] = tagop[bank].mshr;
      hint_present[bank] = hint_outcome[bank].present;
      hint_fetched[bank] = hint_outcome[bank].fetched;
      hint_dropped[bank] = hint_outcome[bank].dropped;
    end
    for (int port = 0; port < NUM_READ_PORTS; port++) begin
      fill_mshr[port] = fill_wr[port].mshr;
    end
  end

  assign free_count = mshr_free;

  assign count_hit = {lookup_count[1].hit, lookup_count[0].hit};
  assign count_miss = {lookup_count[1].miss, lookup_count[0].miss};
  assign count_queue0 = lookup_count[0].queue;
  assign count_queue1 = lookup_count[1].queue;

  // Decide stage and victim of each bank
  for (genvar bank = 0; bank < CACHE_BANKS; bank++) begin : g_decide
    assign dec_valid[bank] = u_cache.g_bank[bank].u_bank.u_decide.i_valid;
    assign dec_lookup[bank] = u_cache.g_bank[bank].u_bank.u_decide.i_op.kind == OP_LOOKUP;
    assign dec_retry[bank] = u_cache.g_bank[bank].u_bank.u_decide.i_op.retry;
    assign dec_kind[bank] = u_cache.g_bank[bank].u_bank.u_decide.o_kind;
    assign dec_way[bank] = u_cache.g_bank[bank].u_bank.u_decide.o_way;
    assign dec_sector[bank] = u_cache.g_bank[bank].u_bank.u_decide.i_op.sector;
    assign dec_slot[bank] = u_cache.g_bank[bank].u_bank.u_decide.i_op.rob_slot;
    assign dec_ways[bank] = u_cache.g_bank[bank].u_bank.u_decide.i_op.ways;
    assign dec_tag_double[bank] = u_cache.g_bank[bank].u_bank.u_decide.i_tag_double;
    assign dec_lru_double[bank] = u_cache.g_bank[bank].u_bank.u_decide.i_lru_double;
    assign victim_allowed[bank] = u_cache.g_bank[bank].u_bank.u_decide.u_victim.i_allowed;
    assign victim_valid[bank] = u_cache.g_bank[bank].u_bank.u_decide.u_victim.i_valid;
    assign victim_filling[bank] = u_cache.g_bank[bank].u_bank.u_decide.u_victim.i_filling;
    assign victim_ages[bank] = u_cache.g_bank[bank].u_bank.u_decide.u_victim.i_ages;
    assign victim_found[bank] = u_cache.g_bank[bank].u_bank.u_decide.u_victim.o_found;
    assign victim_way[bank] = u_cache.g_bank[bank].u_bank.u_decide.u_victim.o_way;
    assign victim_onehot[bank] = u_cache.g_bank[bank].u_bank.u_decide.u_victim.o_onehot;
  end

  // Partition cases
  logic [CACHE_BANKS-1:0] demand;
  logic [CACHE_BANKS-1:0] alloc_invalid;
  logic [CACHE_BANKS-1:0] alloc_lru_masked;
  logic [CACHE_BANKS-1:0] bypass_no_allowed;
  logic [CACHE_BANKS-1:0] bypass_mask_zero;
  logic [CACHE_BANKS-1:0] merge_outside_mask;

  always_comb begin
    for (int bank = 0; bank < CACHE_BANKS; bank++) begin
      demand[bank] = dec_valid[bank] && dec_lookup[bank] && !dec_retry[bank];
      alloc_invalid[bank] = demand[bank] && dec_kind[bank] == DEC_ALLOC
          && !victim_valid[bank][dec_way[bank]];
      alloc_lru_masked[bank] = demand[bank] && dec_kind[bank] == DEC_ALLOC
          && victim_valid[bank][dec_way[bank]] && dec_ways[bank] != '1;
      bypass_no_allowed[bank] = demand[bank] && dec_kind[bank] == DEC_BYPASS
          && dec_ways[bank] != '0 && !victim_found[bank] && dec_tag_double[bank] == '0;
      bypass_mask_zero[bank] = demand[bank] && dec_kind[bank] == DEC_BYPASS && dec_ways[bank] == '0;
      merge_outside_mask[bank] = demand[bank] && dec_kind[bank] == DEC_MERGE
          && !dec_ways[bank][dec_way[bank]];
    end
  end

  cp_cache_victim_invalid :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |alloc_invalid);

  cp_cache_victim_lru_masked :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |alloc_lru_masked);

  cp_cache_bypass_no_allowed :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |bypass_no_allowed);

  cp_cache_mask_zero :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |bypass_mask_zero);

  cp_cache_merge_outside_mask :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |merge_outside_mask);

  // Hint cases
  localparam int HINT_FIFO_DEPTH = 16;
  localparam int HINT_FIFO_W = $clog2(HINT_FIFO_DEPTH);
  localparam int NO_WAY_FREE = PF_RESERVE + 8;

  logic [    NUM_MSHRS-1:0]                      line_filling_r;
  logic [    NUM_MSHRS-1:0]                      line_filling_nxt;
  logic [    NUM_MSHRS-1:0]                      hint_mshr_r;
  logic [    NUM_MSHRS-1:0]                      hint_mshr_nxt;
  logic [    NUM_MSHRS-1:0]                      hint_waiter_r;
  logic [    NUM_MSHRS-1:0]                      hint_waiter_nxt;
  logic [    NUM_MSHRS-1:0][  SECTOR_ADDR_W-1:0] mshr_sector_r;
  logic [    NUM_MSHRS-1:0][  SECTOR_ADDR_W-1:0] mshr_sector_nxt;

  logic [  CACHE_BANKS-1:0][HINT_FIFO_DEPTH-1:0] hint_filling_r;
  logic [  CACHE_BANKS-1:0][HINT_FIFO_DEPTH-1:0] hint_filling_nxt;
  logic [  CACHE_BANKS-1:0][    HINT_FIFO_W-1:0] hint_head_r;
  logic [  CACHE_BANKS-1:0][    HINT_FIFO_W-1:0] hint_head_nxt;
  logic [  CACHE_BANKS-1:0][    HINT_FIFO_W-1:0] hint_tail_r;
  logic [  CACHE_BANKS-1:0][    HINT_FIFO_W-1:0] hint_tail_nxt;

  logic [  CACHE_BANKS-1:0]                      hint_taken;
  logic [  CACHE_BANKS-1:0]                      hint_sector_filling;
  logic [  CACHE_BANKS-1:0]                      hint_merge;
  logic [  CACHE_BANKS-1:0]                      hint_present_filling;
  logic [  CACHE_BANKS-1:0]                      hint_drop_reserve;
  logic [  CACHE_BANKS-1:0]                      hint_drop_no_way;
  logic                                          hint_record;
  logic                                          hint_record_waiters;
  logic                                          hint_record_alone;
  logic [SECTOR_ADDR_W-1:0]                      record_sector;

  assign record_sector = mshr_err.index[SECTOR_OFFSET_W+:SECTOR_ADDR_W];
  assign hint_record = err_valid[1] && err_ready[1]
      && mshr_err.reason inside {ERR_ROW_SLVERR, ERR_ROW_DECERR, ERR_ROW_TIMEOUT};

  // Sectors filling and hint MSHRs, from the traffic between the two units
  always_comb begin
    line_filling_nxt = line_filling_r;
    hint_mshr_nxt = hint_mshr_r;
    hint_waiter_nxt = hint_waiter_r;
    mshr_sector_nxt = mshr_sector_r;
    hint_record_waiters = 1'b0;
    hint_record_alone = 1'b0;

    for (int port = 0; port < NUM_READ_PORTS; port++) begin
      if (fill_write[port]) begin
        line_filling_nxt[fill_wr[port].mshr] = 1'b0;
        hint_mshr_nxt[fill_wr[port].mshr] = 1'b0;
      end
    end
    for (int bank = 0; bank < CACHE_BANKS; bank++) begin
      if (tag_update[bank]) begin
        line_filling_nxt[tagop[bank].mshr] = 1'b0;
      end
      if (merge_accept[bank] && hint_mshr_r[merge[bank].mshr]) begin
        hint_waiter_nxt[merge[bank].mshr] = 1'b1;
      end
    end

    // A record ends its hint MSHR here, whenever nh_mshr frees it
    if (hint_record) begin
      for (int mshr = 0; mshr < NUM_MSHRS; mshr++) begin
        if (hint_mshr_r[mshr] && mshr_sector_r[mshr] == record_sector) begin
          hint_record_waiters |= hint_waiter_r[mshr];
          hint_record_alone |= !hint_waiter_r[mshr];
          hint_mshr_nxt[mshr] = 1'b0;
        end
      end
    end

    for (int bank = 0; bank < CACHE_BANKS; bank++) begin
      if (alloc_valid[bank]) begin
        line_filling_nxt[alloc[bank].mshr] = !alloc[bank].bypass && !alloc[bank].refetch;
        hint_mshr_nxt[alloc[bank].mshr] = alloc[bank].hint;
        hint_waiter_nxt[alloc[bank].mshr] = 1'b0;
        mshr_sector_nxt[alloc[bank].mshr] = alloc[bank].sector;
      end
    end
  end

  // Whether each accepted hint found its sector filling, in order per bank
  always_comb begin
    hint_filling_nxt = hint_filling_r;
    hint_head_nxt = hint_head_r;
    hint_tail_nxt = hint_tail_r;
    for (int bank = 0; bank < CACHE_BANKS; bank++) begin
      hint_taken[bank] = hint_valid[bank] && hint_ready[bank];
      hint_sector_filling[bank] = 1'b0;
      for (int mshr = 0; mshr < NUM_MSHRS; mshr++) begin
        hint_sector_filling[bank] |= line_filling_r[mshr] && mshr_sector_r[mshr] == hint[bank].sector;
      end
      if (hint_taken[bank]) begin
        hint_filling_nxt[bank][hint_tail_r[bank]] = hint_sector_filling[bank];
        hint_tail_nxt[bank] = hint_tail_r[bank] + 1'b1;
      end
      if (hint_outcome_valid[bank]) begin
        hint_head_nxt[bank] = hint_head_r[bank] + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      line_filling_r <= '0;
      hint_mshr_r <= '0;
      hint_waiter_r <= '0;
      mshr_sector_r <= '0;
      hint_filling_r <= '0;
      hint_head_r <= '0;
      hint_tail_r <= '0;
    end else begin
      line_filling_r <= line_filling_nxt;
      hint_mshr_r <= hint_mshr_nxt;
      hint_waiter_r <= hint_waiter_nxt;
      mshr_sector_r <= mshr_sector_nxt;
      hint_filling_r <= hint_filling_nxt;
      hint_head_r <= hint_head_nxt;
      hint_tail_r <= hint_tail_nxt;
    end
  end

  always_comb begin
    for (int bank = 0; bank < CACHE_BANKS; bank++) begin
      hint_merge[bank] = merge_accept[bank] && hint_mshr_r[merge[bank].mshr];
      hint_present_filling[bank] = hint_outcome_valid[bank] && hint_outcome[bank].present
          && hint_filling_r[bank][hint_head_r[bank]];
      hint_drop_reserve[bank] = hint_outcome_valid[bank] && hint_outcome[bank].dropped
          && mshr_free <= (MSHR_W + 1)'(PF_RESERVE);
      hint_drop_no_way[bank] = hint_outcome_valid[bank] && hint_outcome[bank].dropped
          && mshr_free >= (MSHR_W + 1)'(NO_WAY_FREE);
    end
  end

  cp_cache_hint_merge :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |hint_merge);

  cp_cache_hint_present_filling :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |hint_present_filling);

  cp_cache_hint_drop_reserve :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |hint_drop_reserve);

  cp_cache_hint_drop_no_way :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |hint_drop_no_way);

  cp_cache_hint_record_alone :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) hint_record_alone);

  cp_cache_hint_record_waiters :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) hint_record_waiters);

  // Driver rule, ready rule and outcome encoding
  for (genvar bank = 0; bank < CACHE_BANKS; bank++) begin : g_hint_checks
    a_hint_without_demand :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) hint_valid[bank] |-> !req_valid[bank]);

    a_hint_ready_alone :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        req_valid[bank] && req_ready[bank] |-> !hint_ready[bank]);

    a_hint_outcome_onehot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) hint_outcome_valid[bank] |-> $onehot(
        hint_outcome[bank]
    ));
  end


  // Refetches put on AR ahead of their allocation. In the next cycle the read
  // must be on its port's AR under the MSHR and sector that the allocation
  // then takes, and no other read of that MSHR may be loaded onto AR in
  // either cycle or marked to issue after.
  logic [   CACHE_BANKS-1:0]                    ahead_r;
  logic [   CACHE_BANKS-1:0][       MSHR_W-1:0] ahead_mshr_r;
  logic [   CACHE_BANKS-1:0][SECTOR_ADDR_W-1:0] ahead_sector_r;
  logic [   CACHE_BANKS-1:0]                    ahead_port_r;
  logic [   CACHE_BANKS-1:0]                    allocated_r;
  logic [   CACHE_BANKS-1:0][       MSHR_W-1:0] allocated_mshr_r;
  logic [NUM_READ_PORTS-1:0]                    ar_load_any;
  logic [NUM_READ_PORTS-1:0][       MSHR_W-1:0] ar_load_mshr;
  logic [NUM_READ_PORTS-1:0][    READ_ID_W-1:0] arid_of;
  logic [NUM_READ_PORTS-1:0][       ADDR_W-1:0] araddr_of;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ahead_r     <= '0;
      allocated_r <= '0;
    end else begin
      ahead_r <= u_mshr.ahead_go;
      allocated_r <= ahead_r;
    end
  end

  always_ff @(posedge i_clk) begin
    ahead_mshr_r <= u_mshr.cand_idx;
    ahead_sector_r <= refetch_ahead_sector;
    ahead_port_r <= u_mshr.alloc_port;
    allocated_mshr_r <= ahead_mshr_r;
  end

  // Every load into an AR register, picked or direct
  always_comb begin
    for (int port = 0; port < NUM_READ_PORTS; port++) begin
      ar_load_any[port] = u_mshr.ar_load[port] || u_mshr.direct_valid[port];
      ar_load_mshr[port] = u_mshr.direct_valid[port] ? u_mshr.direct_mshr[port]
          : u_mshr.ar_pick[port];
    end
  end

  assign arid_of   = {arid1, arid0};
  assign araddr_of = {araddr1, araddr0};

  function automatic int loads_of(logic [MSHR_W-1:0] mshr);
    int count;
    count = 0;
    for (int port = 0; port < NUM_READ_PORTS; port++) begin
      count += int'(ar_load_any[port] && ar_load_mshr[port] == mshr);
    end
    return count;
  endfunction

  for (genvar bank = 0; bank < CACHE_BANKS; bank++) begin : g_ahead_checks
    a_ahead_one_load :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) u_mshr.ahead_go[bank] |-> loads_of(
        u_mshr.cand_idx[bank]
    ) == 1)
    else $error("nh_cache_tb: refetch put ahead beside another read of its MSHR");

    a_ahead_on_ar :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        ahead_r[bank] |-> arvalid[ahead_port_r[bank]]
        && arid_of[ahead_port_r[bank]][MSHR_W-1:0] == ahead_mshr_r[bank]
        && araddr_of[ahead_port_r[bank]] == {ahead_sector_r[bank], SECTOR_OFFSET_W'(0)})
    else $error("nh_cache_tb: refetch put ahead is not on its port's AR");

    a_ahead_allocated :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        ahead_r[bank] |-> alloc_valid[bank] && alloc[bank].refetch
        && alloc[bank].mshr == ahead_mshr_r[bank] && alloc[bank].sector == ahead_sector_r[bank])
    else $error("nh_cache_tb: refetch put ahead and allocated under another MSHR or sector");

    a_ahead_no_second_load :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) ahead_r[bank] |-> loads_of(
        ahead_mshr_r[bank]
    ) == 0)
    else $error("nh_cache_tb: second read of an MSHR whose refetch went ahead");

    a_ahead_not_issued :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        allocated_r[bank] |-> !u_mshr.issue_r[allocated_mshr_r[bank]])
    else $error("nh_cache_tb: MSHR whose refetch went ahead marked to issue again");

    cp_cache_refetch_ahead :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) ahead_r[bank]);
  end

endmodule
