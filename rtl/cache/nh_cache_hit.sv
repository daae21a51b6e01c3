// Hit side of a cache bank: the data RAM and its filling bits, the hit FIFO
// toward the ROB, the refetch of a data word with a double error, the scrub
// of words with errors and the data error events. A hit read from the write
// stage comes out of the decode three cycles later and goes to the hit FIFO,
// is answered by a refetch, or goes back round the pipeline as a retry.
module nh_cache_hit
  import nh_pkg::*;
  import nh_cache_pkg::*;
#(
    parameter int EVENT_DEPTH = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // Fill writes from the two read ports, and fills landed in the data RAM
    input  logic        [NUM_READ_PORTS-1:0]             i_fill_valid,
    output logic        [NUM_READ_PORTS-1:0]             o_fill_ready,
    input  fill_write_t [NUM_READ_PORTS-1:0]             i_fill,
    output logic        [        HALVES-1:0]             o_fill_full,
    output logic        [        HALVES-1:0]             o_landed_valid,
    output logic        [        HALVES-1:0][MSHR_W-1:0] o_landed_mshr,

    // Filling bits of the set in the decide stage
    input  logic [BANK_SET_W-1:0] i_decide_set,
    input  logic [CACHE_WAYS-1:0] i_filling_add,
    input  logic                  i_tagop_clear,
    input  logic [     WAY_W-1:0] i_tagop_way,
    output logic [CACHE_WAYS-1:0] o_filling,

    // Hit read from the write stage
    input  logic                     i_read_valid,
    input  logic [   BANK_SET_W-1:0] i_read_set,
    input  logic [        WAY_W-1:0] i_read_way,
    input  logic [SECTOR_ADDR_W-1:0] i_read_sector,
    input  logic [   ROB_SLOT_W-1:0] i_read_slot,
    output logic                     o_hit_credit,

    // Hit data, and lookups that go round again
    output logic                           o_hit_valid,
    input  logic                           i_hit_ready,
    output rob_write_t                     o_hit,
    output logic                           o_retry_valid,
    output logic       [SECTOR_ADDR_W-1:0] o_retry_sector,
    output logic       [   ROB_SLOT_W-1:0] o_retry_slot,
    input  logic                           i_retry_taken,

    // Refetch on the bank's MSHR candidate
    input  logic                     i_alloc_ok,
    input  logic                     i_write_alloc,
    input  logic                     i_decide_take,
    output logic                     o_decide_alloc_ok,
    output logic                     o_refetch_take,
    output logic [SECTOR_ADDR_W-1:0] o_refetch_sector,
    output logic [   ROB_SLOT_W-1:0] o_refetch_slot,
    output logic                     o_refetch_ahead,
    output logic [SECTOR_ADDR_W-1:0] o_refetch_ahead_sector,

    // Scrub ops into the lookup pipeline
    output logic                     o_scrub_valid,
    output logic [SECTOR_ADDR_W-1:0] o_scrub_sector,
    input  logic                     i_scrub_taken,

    // Data error events, ECC counts and injection
    output logic                                   o_event_valid,
    input  logic                                   i_event_pop,
    output err_event_t                             o_event,
    output logic       [$clog2(EVENT_DEPTH+1)-1:0] o_event_count,
    output logic                                   o_ecc_single,
    output logic                                   o_ecc_double,
    output logic                                   o_data_we,
    input  logic       [          DATA_CODE_W-1:0] i_data_flip
);

  localparam int HIT_DEPTH = 7;

  typedef struct packed {
    logic [SECTOR_W-1:0] data;
    logic [SECTOR_ADDR_W-1:0] sector;
    logic [ROB_SLOT_W-1:0] rob_slot;
    logic retry;
  } hit_entry_t;

  // ---------------------------------------------------------------------------
  // Hit FIFO

  logic                                 hit_push;
  hit_entry_t                           hit_push_data;
  logic                                 hit_head_valid;
  logic                                 hit_pop;
  hit_entry_t                           hit_head;
  logic       [$clog2(HIT_DEPTH+1)-1:0] hit_count;

  nh_fifo #(
      .WIDTH($bits(hit_entry_t)),
      .DEPTH(HIT_DEPTH)
  ) u_hit (
      .i_clk,
      .i_rst_n,
      .i_push_valid(hit_push),
      .o_push_ready(),
      .i_push_data (hit_push_data),
      .o_pop_valid (hit_head_valid),
      .i_pop_ready (hit_pop),
      .o_pop_data  (hit_head),
      .o_count     (hit_count),
      .o_empty     (),
      .o_full      ()
  );

  // A head marked retry looks its sector up again as a bypass miss instead of
  // going to the ROB
  assign o_retry_valid = hit_head_valid && hit_head.retry;
  assign o_retry_sector = hit_head.sector;
  assign o_retry_slot = hit_head.rob_slot;
  assign o_hit_valid = hit_head_valid && !hit_head.retry;
  assign o_hit.slot = hit_head.rob_slot;
  assign o_hit.data = hit_head.data;
  assign o_hit.err = RD_OK;
  assign hit_pop = i_retry_taken || (o_hit_valid && i_hit_ready);

  // ---------------------------------------------------------------------------
  // Data error events

  logic       data_event_push;
  err_event_t data_event_data;

  nh_fifo #(
      .WIDTH($bits(err_event_t)),
      .DEPTH(EVENT_DEPTH)
  ) u_data_events (
      .i_clk,
      .i_rst_n,
      .i_push_valid(data_event_push),
      .o_push_ready(),
      .i_push_data (data_event_data),
      .o_pop_valid (o_event_valid),
      .i_pop_ready (i_event_pop),
      .o_pop_data  (o_event),
      .o_count     (o_event_count),
      .o_empty     (),
      .o_full      ()
  );

  // ---------------------------------------------------------------------------
  // Data RAM

  logic [       HALVES-1:0][BANK_SET_W-1:0] landed_set;
  logic [       HALVES-1:0][     WAY_W-1:0] landed_way;
  logic                                     read_valid;
  logic [     SECTOR_W-1:0]                 read_data;
  logic                                     read_single;
  logic                                     read_double;
  logic [SECTOR_ADDR_W-1:0]                 read_sector;
  logic [   ROB_SLOT_W-1:0]                 read_slot;
  logic                                     early_valid;
  logic                                     early_double;
  logic [SECTOR_ADDR_W-1:0]                 early_sector;
  logic [   ROB_SLOT_W-1:0]                 early_slot;
  logic                                     hit_in_s5_r;

  nh_cache_data u_data (
      .i_clk,
      .i_rst_n,
      .i_fill_valid  (i_fill_valid),
      .o_fill_ready  (o_fill_ready),
      .i_fill        (i_fill),
      .o_fill_full   (o_fill_full),
      .o_landed_valid(o_landed_valid),
      .o_landed_mshr (o_landed_mshr),
      .o_landed_set  (landed_set),
      .o_landed_way  (landed_way),
      .i_read_valid  (i_read_valid),
      .i_read_set    (i_read_set),
      .i_read_way    (i_read_way),
      .i_read_sector (i_read_sector),
      .i_read_slot   (i_read_slot),
      .o_read_valid  (read_valid),
      .o_read_data   (read_data),
      .o_read_single (read_single),
      .o_read_double (read_double),
      .o_read_sector (read_sector),
      .o_read_slot   (read_slot),
      .o_early_valid (early_valid),
      .o_early_double(early_double),
      .o_early_sector(early_sector),
      .o_early_slot  (early_slot),
      .o_data_we     (o_data_we),
      .i_data_flip   (i_data_flip)
  );

  // Filling bits: set by an allocation, cleared when the fill lands or by an
  // error-fill tag update
  logic [CACHE_WAYS-1:0] filling_r  [BANK_SETS];
  logic [CACHE_WAYS-1:0] filling_clr[BANK_SETS];

  always_comb begin
    for (int set = 0; set < BANK_SETS; set++) begin
      filling_clr[set] = '0;
    end
    for (int half = 0; half < HALVES; half++) begin
      if (o_landed_valid[half]) begin
        filling_clr[landed_set[half]][landed_way[half]] = 1'b1;
      end
    end
    if (i_tagop_clear) begin
      filling_clr[i_decide_set][i_tagop_way] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int set = 0; set < BANK_SETS; set++) begin
        filling_r[set] <= '0;
      end
    end else begin
      for (int set = 0; set < BANK_SETS; set++) begin
        filling_r[set] <= (filling_r[set] & ~filling_clr[set])
            | ((int'(i_decide_set) == set) ? i_filling_add : '0);
      end
    end
  end

  assign o_filling = filling_r[i_decide_set];

  // Refetch of a data word with a double error. The data RAM's output is
  // decoded in its own cycle, so the error is seen a cycle before the decoded
  // word arrives here. From the next cycle the refetch allocates the bank's
  // MSHR candidate as a bypass read, which nh_mshr loads into a free AR
  // register in the same cycle, and the scrub drops the line. While the
  // refetch waits for the candidate the decide stage gets none, and a double
  // error that finds the register full and not leaving goes round the
  // pipeline as a bypass miss instead.
  //
  // The register keeps the RAM output and its decode off o_alloc. Taken
  // straight to nh_mshr, they ran from the RAM's row select into the waiter
  // links of nh_mshr and missed the clock of nh_top by 87 ps in synthesis.
  //
  // To put the read on AR as early as a miss of the same lookup, the flag
  // also tells nh_mshr to load the sector into a free AR register at once
  // (o_refetch_ahead), under the bank's candidate. We do that only when the
  // refetch will surely allocate that candidate in the next cycle: the
  // register is empty, and neither the write stage nor the decide stage
  // takes the candidate now, so none will take it then either.
  logic                     refetch_pend_r;
  logic                     refetch_accept;
  logic                     early_taken_r;
  logic [SECTOR_ADDR_W-1:0] refetch_sector_r;
  logic [   ROB_SLOT_W-1:0] refetch_slot_r;

  assign o_decide_alloc_ok = i_alloc_ok && !refetch_pend_r;
  assign o_refetch_take = refetch_pend_r && i_alloc_ok && !i_write_alloc;
  assign o_refetch_sector = refetch_sector_r;
  assign o_refetch_slot = refetch_slot_r;
  assign refetch_accept = early_valid && early_double && (!refetch_pend_r || o_refetch_take);
  assign o_refetch_ahead = early_valid && early_double && !refetch_pend_r && i_alloc_ok
      && !i_write_alloc && !i_decide_take;
  assign o_refetch_ahead_sector = early_sector;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      refetch_pend_r <= 1'b0;
      early_taken_r  <= 1'b0;
    end else begin
      refetch_pend_r <= refetch_accept || (refetch_pend_r && !o_refetch_take);
      early_taken_r  <= refetch_accept;
    end
  end

  always_ff @(posedge i_clk) begin
    if (refetch_accept) begin
      refetch_sector_r <= early_sector;
      refetch_slot_r   <= early_slot;
    end
  end

  // A double error is answered by its refetch, or goes round again as a
  // bypass miss
  assign hit_push = read_valid && !early_taken_r;
  assign hit_push_data.data = read_data;
  assign hit_push_data.sector = read_sector;
  assign hit_push_data.rob_slot = read_slot;
  assign hit_push_data.retry = read_double;

  assign data_event_push = o_ecc_double;
  always_comb begin
    data_event_data = '0;
    data_event_data.reason = ERR_CACHE_DATA_ECC;
    data_event_data.index = INDEX_W'(read_sector);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hit_in_s5_r <= 1'b0;
    end else begin
      hit_in_s5_r <= i_read_valid;
    end
  end

  // Hit FIFO credit: every hit between decide and the FIFO holds a place
  assign o_hit_credit = int'(hit_count) + int'(i_read_valid) + int'(hit_in_s5_r) + int'(read_valid)
      < HIT_DEPTH;

  // A data word with an error drops its line, counted and logged once
  nh_cache_scrub u_scrub (
      .i_clk,
      .i_rst_n,
      .i_read_valid  (read_valid),
      .i_read_single (read_single),
      .i_read_double (read_double),
      .i_read_sector (read_sector),
      .o_count_single(o_ecc_single),
      .o_count_double(o_ecc_double),
      .o_op_valid    (o_scrub_valid),
      .o_op_sector   (o_scrub_sector),
      .i_op_taken    (i_scrub_taken)
  );

`ifndef SYNTHESIS
  a_hit_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_hit_valid && !i_hit_ready |=> o_hit_valid && $stable(
      o_hit
  ))
  else $error("nh_cache_hit: hit data changed while waiting");

  a_hit_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hit_push |-> int'(hit_count) < HIT_DEPTH)
  else $error("nh_cache_hit: hit FIFO overflow");

  a_event_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      data_event_push |-> int'(o_event_count) < EVENT_DEPTH)
  else $error("nh_cache_hit: data error event FIFO overflow");

  a_retry_taken_when_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_retry_taken |-> o_retry_valid)
  else $error("nh_cache_hit: retry taken while none was offered");

  for (genvar half = 0; half < HALVES; half++) begin : g_landed_checks
    a_fill_lands_on_filling :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_landed_valid[half] |-> filling_r[landed_set[half]][landed_way[half]])
    else $error("nh_cache_hit: a fill landed on a line that was not filling");
  end

  a_refetch_accept_decoded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      refetch_accept |=> read_valid && read_double && read_sector == $past(
      early_sector
  ))
  else $error("nh_cache_hit: refetch accepted without a double error in the decode");

  a_ahead_then_alloc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_refetch_ahead |=> o_refetch_take && o_refetch_sector == $past(
      o_refetch_ahead_sector
  ))
  else $error("nh_cache_hit: refetch put on AR ahead and not allocated in the next cycle");

  a_refetch_not_with_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_refetch_take && i_write_alloc))
  else $error("nh_cache_hit: refetch allocation met one from the write stage");
`endif

endmodule
