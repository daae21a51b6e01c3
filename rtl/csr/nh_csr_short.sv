// Short bags on their way to the window. A bag of 1 to 8 positions reserves
// the beats that hold its indices (and its weights) in a ring of 8 beats per
// array, then waits in a queue of up to 16 bags while the stream reads those
// beats in bursts, ahead of the window. A beat shared with the previous short
// bag of the job is reserved once. Faults stay with their beats until a bag
// takes a position from them, and closing bags hand entries back.
module nh_csr_short
  import nh_pkg::*;
  import nh_csr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic [NUM_JOB_SLOTS-1:0] i_ending,

    // Bags and job ends from the opener
    input  logic       i_item_valid,
    output logic       o_item_ready,
    input  open_item_t i_item,

    // The same, in order, to the window
    output logic       o_item_valid,
    input  logic       i_item_ready,
    output open_item_t o_item,

    // Stream reads
    output logic      o_req_valid,
    input  logic      i_req_take,
    output read_req_t o_req,

    // Landed beats
    input logic  i_land_valid,
    input land_t i_land,

    // Ring state for the window, the entries it reads and those it hands back
    output logic   [1:0][  SHORT_BEATS-1:0] o_landed,
    output logic   [1:0][  SHORT_BEATS-1:0] o_fail,
    output logic   [1:0][  SHORT_BEATS-1:0] o_timeout,
    output logic   [1:0][  SHORT_BEATS-1:0] o_used,
    input  logic   [1:0]                    i_use_valid,
    input  logic   [1:0][SHORT_ENTRY_W-1:0] i_use_entry,
    input  freed_t                          i_freed
);

  localparam int KINDS = 2;
  localparam int KIND_IDX = 0;
  localparam int KIND_WGT = 1;
  localparam int READS = 1 << WINDOW_W;
  localparam int ITEM_COUNT_W = $clog2(LOOKAHEAD + 1);
  localparam int MIN_BURST = 2;

  // Rings
  logic       [        KINDS-1:0][SHORT_COUNT_W-1:0]               alloc_r;
  logic       [        KINDS-1:0][SHORT_COUNT_W-1:0]               freed_r;
  logic       [        KINDS-1:0][  SHORT_BEATS-1:0]               landed_r;
  logic       [        KINDS-1:0][  SHORT_BEATS-1:0]               fail_r;
  logic       [        KINDS-1:0][  SHORT_BEATS-1:0]               timeout_r;
  logic       [        KINDS-1:0][  SHORT_BEATS-1:0]               used_r;
  logic       [        KINDS-1:0][  SHORT_BEATS-1:0]               requested_r;
  logic       [        KINDS-1:0][  SHORT_BEATS-1:0][WINDOW_W-1:0] read_id_r;

  // The job's last reserved beat, and the beats not yet asked for
  logic       [        KINDS-1:0]                                  last_valid_r;
  logic       [        KINDS-1:0][  BEAT_ADDR_W-1:0]               last_addr_r;
  logic       [        KINDS-1:0][  BEAT_ADDR_W-1:0]               last_next_r;
  logic       [        KINDS-1:0][SHORT_COUNT_W-1:0]               run_left_r;
  logic       [        KINDS-1:0][  BEAT_ADDR_W-1:0]               run_addr_r;
  logic       [        KINDS-1:0][   JOB_SLOT_W-1:0]               run_job_r;
  logic       [        KINDS-1:0][        READS-1:0]               id_busy_r;
  logic       [        KINDS-1:0][     WINDOW_W-1:0]               next_id_r;
  logic                                                            turn_r;
  logic                                                            grew_r;
  logic                                                            long_seen_r;

  // Bags in
  logic                                                            item_drop;
  logic                                                            short_item;
  logic       [        KINDS-1:0]                                  wanted;
  logic       [        KINDS-1:0][  BEAT_ADDR_W-1:0]               item_addr;
  logic       [        KINDS-1:0][  BEAT_ADDR_W-1:0]               item_last;
  logic       [        KINDS-1:0][SHORT_COUNT_W-1:0]               item_beats;
  logic       [        KINDS-1:0]                                  share;
  logic       [        KINDS-1:0][SHORT_COUNT_W-1:0]               fresh;
  logic       [        KINDS-1:0][SHORT_COUNT_W-1:0]               space;
  logic       [        KINDS-1:0]                                  joins;
  logic       [        KINDS-1:0]                                  fits;
  logic       [        KINDS-1:0][SHORT_COUNT_W-1:0]               alloc_nxt;
  logic                                                            push_ready;
  logic                                                            take_in;
  open_item_t                                                      pushed;
  logic       [ ITEM_COUNT_W-1:0]                                  unused_item_count;
  logic                                                            unused_item_empty;
  logic                                                            unused_item_full;

  // Reads
  logic       [        KINDS-1:0]                                  want;
  logic       [        KINDS-1:0]                                  drop;
  logic       [        KINDS-1:0][SHORT_COUNT_W-1:0]               req_beats;
  logic       [        KINDS-1:0][SHORT_ENTRY_W-1:0]               run_entry;
  logic       [        KINDS-1:0][  SHORT_BEATS-1:0]               req_mask;
  logic       [        KINDS-1:0][  SHORT_BEATS-1:0]               alloc_mask;
  logic                                                            pick_wgt;
  logic       [        KINDS-1:0]                                  take_kind;

  // Landing
  logic                                                            land_short;
  logic                                                            land_kind;
  logic       [SHORT_ENTRY_W-1:0]                                  land_entry;

  // Reservations. A bag of a job that has ended is dropped at once, as the
  // window would drop it, because the opener may change it while it waits.
  assign item_drop = !i_item.eoj && i_ending[i_item.bag.job];
  assign short_item = !i_item.eoj && i_item.bag.len != '0
      && i_item.bag.len <= BAG_LEN_W'(SHORT_LEN_MAX) && !item_drop;

  always_comb begin
    for (int kind = 0; kind < KINDS; kind++) begin
      logic [SHORT_COUNT_W-1:0] held;
      wanted[kind] = short_item && (kind == KIND_IDX || i_item.bag.wsum);
      item_addr[kind] = (kind == KIND_WGT) ? i_item.bag.wgt_addr : i_item.bag.idx_addr;
      item_beats[kind] = SHORT_COUNT_W'((kind == KIND_WGT) ? i_item.bag.wgt_beats
                                                           : i_item.bag.idx_beats);
      item_last[kind] = item_addr[kind] + BEAT_ADDR_W'(item_beats[kind]) - 1'b1;
      share[kind] = last_valid_r[kind] && item_addr[kind] == last_addr_r[kind];
      fresh[kind] = item_beats[kind] - SHORT_COUNT_W'(share[kind]);
      held = alloc_r[kind] - freed_r[kind];
      space[kind] = SHORT_COUNT_W'(SHORT_BEATS) - held;
      joins[kind] = run_left_r[kind] == '0
          || (last_valid_r[kind] && (share[kind] || item_addr[kind] == last_next_r[kind]));
      fits[kind] = !wanted[kind] || fresh[kind] == '0 || (fresh[kind] <= space[kind] && joins[kind]);
      alloc_nxt[kind] = alloc_r[kind] + (wanted[kind] ? fresh[kind] : '0);
    end
  end

  assign o_item_ready = item_drop || (push_ready && (&fits));
  assign take_in = i_item_valid && !item_drop && push_ready && (&fits);

  // The bag as the window sees it, with its first entries and what its close frees
  always_comb begin
    pushed = i_item;
    pushed.freed = '0;
    if (i_item.eoj) begin
      pushed.freed.valid = 1'b1;
      pushed.freed.idx   = alloc_r[KIND_IDX];
      pushed.freed.wgt   = alloc_r[KIND_WGT];
    end else if (short_item) begin
      pushed.bag.short_bag = 1'b1;
      pushed.bag.idx_beats = '0;
      pushed.bag.wgt_beats = '0;
      pushed.bag.idx_entry = SHORT_ENTRY_W'(alloc_r[KIND_IDX] - SHORT_COUNT_W'(share[KIND_IDX]));
      pushed.bag.wgt_entry = SHORT_ENTRY_W'(alloc_r[KIND_WGT] - SHORT_COUNT_W'(share[KIND_WGT]));
      pushed.freed.valid = 1'b1;
      pushed.freed.idx = alloc_nxt[KIND_IDX] - 1'b1;
      pushed.freed.wgt = wanted[KIND_WGT] ? alloc_nxt[KIND_WGT] - 1'b1 : alloc_r[KIND_WGT];
    end
  end

  nh_fifo #(
      .WIDTH($bits(open_item_t)),
      .DEPTH(LOOKAHEAD)
  ) u_items (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(take_in),
      .o_push_ready(push_ready),
      .i_push_data (pushed),
      .o_pop_valid (o_item_valid),
      .i_pop_ready (i_item_ready),
      .o_pop_data  (o_item),
      .o_count     (unused_item_count),
      .o_empty     (unused_item_empty),
      .o_full      (unused_item_full)
  );

  // Stream reads, index and weight beats in turn. A run waits to grow to a
  // few beats while short bags keep coming, and goes out as it is a cycle
  // after they stop. A run of an ending job is dropped, and its entries wait
  // for the job's end.
  always_comb begin
    for (int kind = 0; kind < KINDS; kind++) begin
      logic [PAGE_BEAT_W:0] to_page;
      to_page = (PAGE_BEAT_W + 1)'(PAGE_BEATS) - {1'b0, run_addr_r[kind][PAGE_BEAT_W-1:0]};
      req_beats[kind] = run_left_r[kind];
      if (to_page < (PAGE_BEAT_W + 1)'(run_left_r[kind])) begin
        req_beats[kind] = SHORT_COUNT_W'(to_page);
      end
      run_entry[kind] = SHORT_ENTRY_W'(alloc_r[kind] - run_left_r[kind]);
      drop[kind] = run_left_r[kind] != '0 && i_ending[run_job_r[kind]];
      want[kind] = run_left_r[kind] != '0 && !i_ending[run_job_r[kind]]
          && !id_busy_r[kind][next_id_r[kind]]
          && (run_left_r[kind] >= SHORT_COUNT_W'(MIN_BURST) || !grew_r);
    end
  end

  // Entries a read asks for and entries a bag takes, counted round the ring
  always_comb begin
    for (int kind = 0; kind < KINDS; kind++) begin
      for (int entry = 0; entry < SHORT_BEATS; entry++) begin
        logic [SHORT_ENTRY_W-1:0] past_run;
        logic [SHORT_ENTRY_W-1:0] past_alloc;
        past_run = SHORT_ENTRY_W'(entry) - run_entry[kind];
        past_alloc = SHORT_ENTRY_W'(entry) - SHORT_ENTRY_W'(alloc_r[kind]);
        req_mask[kind][entry] = SHORT_COUNT_W'(past_run) < req_beats[kind];
        alloc_mask[kind][entry] = SHORT_COUNT_W'(past_alloc) < fresh[kind];
      end
    end
  end

  assign pick_wgt = want[KIND_WGT] && (!want[KIND_IDX] || turn_r);
  assign o_req_valid = |want;
  assign take_kind = {i_req_take && pick_wgt, i_req_take && !pick_wgt};

  always_comb begin
    o_req = '0;
    o_req.addr = run_addr_r[pick_wgt];
    o_req.beats = BURST_W'(req_beats[pick_wgt]);
    o_req.kind = pick_wgt ? KIND_SHORT_WEIGHT : KIND_SHORT_INDEX;
    o_req.job = run_job_r[pick_wgt];
    o_req.win = next_id_r[pick_wgt];
    o_req.entry = OFF_ENTRY_W'(run_entry[pick_wgt]);
  end

  // A retired read fails every beat of it that has not arrived
  assign land_short = i_land_valid
      && (i_land.kind == KIND_SHORT_INDEX || i_land.kind == KIND_SHORT_WEIGHT);
  assign land_kind = i_land.kind == KIND_SHORT_WEIGHT;
  assign land_entry = i_land.entry[SHORT_ENTRY_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_r <= '0;
      freed_r <= '0;
      landed_r <= '0;
      fail_r <= '0;
      timeout_r <= '0;
      used_r <= '0;
      requested_r <= '0;
      read_id_r <= '0;
      last_valid_r <= '0;
      last_addr_r <= '0;
      last_next_r <= '0;
      run_left_r <= '0;
      run_addr_r <= '0;
      run_job_r <= '0;
      id_busy_r <= '0;
      next_id_r <= '0;
      turn_r <= 1'b0;
      grew_r <= 1'b0;
      long_seen_r <= 1'b0;
    end else begin
      if (i_req_take) begin
        turn_r <= !pick_wgt;
      end
      grew_r <= take_in && short_item;
      if (take_in) begin
        long_seen_r <= !i_item.eoj && (long_seen_r || i_item.bag.len > BAG_LEN_W'(SHORT_LEN_MAX));
      end

      for (int kind = 0; kind < KINDS; kind++) begin
        logic [SHORT_COUNT_W-1:0] run_left;
        run_left = run_left_r[kind];

        // Read asked for
        if (take_kind[kind]) begin
          run_left = run_left - req_beats[kind];
          run_addr_r[kind] <= run_addr_r[kind] + BEAT_ADDR_W'(req_beats[kind]);
          id_busy_r[kind][next_id_r[kind]] <= 1'b1;
          next_id_r[kind] <= next_id_r[kind] + 1'b1;
          for (int entry = 0; entry < SHORT_BEATS; entry++) begin
            if (req_mask[kind][entry]) begin
              requested_r[kind][entry] <= 1'b1;
              read_id_r[kind][entry]   <= next_id_r[kind];
            end
          end
        end
        if (drop[kind]) begin
          run_left = '0;
        end

        // Beats landed
        if (land_short && land_kind == kind[0]) begin
          if (i_land.err == RD_TIMEOUT) begin
            for (int entry = 0; entry < SHORT_BEATS; entry++) begin
              if (requested_r[kind][entry] && !landed_r[kind][entry]
                  && read_id_r[kind][entry] == i_land.win) begin
                landed_r[kind][entry]  <= 1'b1;
                fail_r[kind][entry]    <= 1'b1;
                timeout_r[kind][entry] <= 1'b1;
              end
            end
          end else begin
            landed_r[kind][land_entry] <= 1'b1;
            fail_r[kind][land_entry]   <= i_land.err != RD_OK;
          end
          if (i_land.last) begin
            id_busy_r[kind][i_land.win] <= 1'b0;
          end
        end

        // First reads of each entry, for the ECC count
        if (i_use_valid[kind]) begin
          used_r[kind][i_use_entry[kind]] <= 1'b1;
        end

        // Entries handed back by closes
        if (i_freed.valid) begin
          freed_r[kind] <= (kind == KIND_WGT) ? i_freed.wgt : i_freed.idx;
        end

        // Bag taken: new entries start clean, and a run grows or starts
        if (take_in && wanted[kind] && fresh[kind] != '0) begin
          for (int entry = 0; entry < SHORT_BEATS; entry++) begin
            if (alloc_mask[kind][entry]) begin
              landed_r[kind][entry] <= 1'b0;
              fail_r[kind][entry] <= 1'b0;
              timeout_r[kind][entry] <= 1'b0;
              used_r[kind][entry] <= 1'b0;
              requested_r[kind][entry] <= 1'b0;
            end
          end
          if (run_left == '0) begin
            run_addr_r[kind] <= item_addr[kind] + BEAT_ADDR_W'(share[kind]);
            run_job_r[kind]  <= i_item.bag.job;
          end
          run_left = run_left + fresh[kind];
        end
        run_left_r[kind] <= run_left;
        alloc_r[kind] <= take_in ? alloc_nxt[kind] : alloc_r[kind];

        if (take_in && wanted[kind]) begin
          last_valid_r[kind] <= 1'b1;
          last_addr_r[kind]  <= item_last[kind];
          last_next_r[kind]  <= item_last[kind] + 1'b1;
        end
        if (take_in && i_item.eoj) begin
          last_valid_r[kind] <= 1'b0;
        end
      end
    end
  end

  assign o_landed  = landed_r;
  assign o_fail    = fail_r;
  assign o_timeout = timeout_r;
  assign o_used    = used_r;

  // Fields read elsewhere
  logic unused_bits;
  assign unused_bits = ^{i_land.job, i_land.code};

`ifndef SYNTHESIS
  a_item_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_item_valid && !o_item_ready |=> i_item_valid && $stable(
      i_item
  ))
  else $error("nh_csr_short: opener item changed before it was taken");

  a_take_wanted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_req_take |-> o_req_valid)
  else $error("nh_csr_short: stream read taken that was not asked for");

  a_short_in_ring :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      short_item |-> item_beats[KIND_IDX] != '0 && item_beats[KIND_IDX] <= SHORT_COUNT_W'(3)
      && (!i_item.bag.wsum || item_beats[KIND_WGT] != '0 && item_beats[KIND_WGT] <= SHORT_COUNT_W'(2)))
  else $error("nh_csr_short: short bag over more beats than it can hold");

  for (genvar kind = 0; kind < KINDS; kind++) begin : g_ring_checks
    a_ring_bounded :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        SHORT_COUNT_W'(alloc_r[kind] - freed_r[kind]) <= SHORT_COUNT_W'(SHORT_BEATS)
        && run_left_r[kind] <= SHORT_COUNT_W'(alloc_r[kind] - freed_r[kind]))
    else $error("nh_csr_short: ring %0d holds more than it has", kind);

    a_freed_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_freed.valid |-> SHORT_COUNT_W'(((kind == KIND_WGT) ? i_freed.wgt : i_freed.idx)
        - freed_r[kind]) <= SHORT_COUNT_W'(alloc_r[kind] - freed_r[kind]))
    else $error("nh_csr_short: ring %0d handed back entries it did not hold", kind);

    a_land_requested :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        land_short && land_kind == kind[0] && i_land.err != RD_TIMEOUT
        |-> requested_r[kind][land_entry] && !landed_r[kind][land_entry]
        && id_busy_r[kind][i_land.win] && read_id_r[kind][land_entry] == i_land.win)
    else
      $error(
          "nh_csr_short: beat landed in ring %0d entry %0d, read %0d, not waiting for it (%b %b %b %0d)",
          kind,
          land_entry,
          i_land.win,
          requested_r[kind][land_entry],
          landed_r[kind][land_entry],
          id_busy_r[kind][i_land.win],
          read_id_r[kind][land_entry]
      );

    a_no_drop_and_grow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        drop[kind] |-> !(take_in && wanted[kind] && fresh[kind] != '0))
    else $error("nh_csr_short: run of ring %0d grew while it was dropped", kind);
  end

  // Stream use, a change between the stream and per-slot refills inside a
  // job, and a failed stream beat
  cp_short_bag :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) take_in && short_item);

  cp_short_shared_beat :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) take_in && short_item && share[KIND_IDX]);

  cp_short_after_long :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) take_in && short_item && long_seen_r);

  cp_long_after_short :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      take_in && !i_item.eoj && i_item.bag.len > BAG_LEN_W'(SHORT_LEN_MAX) && last_valid_r[KIND_IDX]);

  cp_short_read_error :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      land_short && i_land.err != RD_OK && i_land.err != RD_TIMEOUT);

  cp_short_read_timeout :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) land_short && i_land.err == RD_TIMEOUT);
`endif

endmodule
