// Prefetch unit. It holds one pending PREFETCH command per queue and runs
// them one at a time in hand-off order, sending each list's rows to nh_agen
// while the free MSHRs cover the reserve and the hint sectors in flight. A
// dropped command sends nothing more but stays running until every row,
// sector and list read of it has ended, so everything in flight belongs to it.
module nh_pf
  import nh_pkg::*;
  import nh_pf_pkg::*;
#(
    parameter int RING_BEATS  = PF_RING_BEATS,
    parameter int BURST_BEATS = PF_BURST_BEATS,
    parameter int READS       = PF_READS
) (
    input logic i_clk,
    input logic i_rst_n,

    // Commands from nh_qmgr
    input logic    i_cmd_valid,
    input pf_cmd_t i_cmd,

    // Drops
    input logic [NUM_QUEUES-1:0] i_drop_queue,
    input logic [NUM_QUEUES-1:0] i_ways_write,
    input logic                  i_commit_valid,
    input logic [   TABLE_W-1:0] i_commit_table,

    // List reads
    output logic         o_list_req_valid,
    input  logic         i_list_req_ready,
    output ctrl_rd_req_t o_list_req,
    input  logic         i_list_rsp_valid,
    input  ctrl_rd_rsp_t i_list_rsp,

    // Rows to nh_agen
    output logic      o_row_valid,
    input  logic      i_row_ready,
    output hint_row_t o_row,
    output logic      o_running,
    output pf_ctx_t   o_ctx,
    output logic      o_flush,

    // Accounting of nh_agen, the cache banks and nh_mshr
    input hint_acct_t                      i_acct,
    input logic                            i_agen_busy,
    input logic          [CACHE_BANKS-1:0] i_outcome_valid,
    input hint_outcome_t [CACHE_BANKS-1:0] i_outcome,
    input logic          [       MSHR_W:0] i_mshr_free,
    input logic          [   PF_END_W-1:0] i_hint_end,

    // Counters and status
    output pf_count_t o_count,
    output logic      o_busy,

    // Error records
    output logic       o_err_valid,
    input  logic       i_err_ready,
    output err_event_t o_err_event
);

  localparam int BANK_COUNT_W = $clog2(CACHE_BANKS + 1);
  localparam int DROP_LEVELS = $clog2(NUM_QUEUES + 3);
  localparam int DROP_TERMS = 1 << DROP_LEVELS;
  localparam int UNITS_W = PF_OWED_W - PF_COUNT_W;

  // Pending commands, one per queue, and their hand-off order
  logic          [  NUM_QUEUES-1:0]                 pend_valid_r;
  pf_cmd_t       [  NUM_QUEUES-1:0]                 pend_cmd_r;
  logic          [  NUM_QUEUES-1:0][NUM_QUEUES-1:0] older_r;
  logic          [  NUM_QUEUES-1:0]                 queue_drop;
  logic          [  NUM_QUEUES-1:0]                 pend_drop;
  logic          [  NUM_QUEUES-1:0]                 oldest;
  logic                                             in_drop;
  logic                                             in_keep;
  logic                                             start;
  logic                                             start_drop;
  pf_cmd_t                                          start_cmd;

  // Running command
  logic                                             run_valid_r;
  pf_ctx_t                                          run_ctx_r;
  logic          [  PF_COUNT_W-1:0]                 run_count_r;
  logic                                             unused_start_dropped;
  logic                                             dropped_r;
  logic                                             flush_r;
  logic                                             cut_r;
  logic                                             record_done_r;
  logic                                             run_drop;
  logic          [  PF_COUNT_W-1:0]                 taken_r;
  logic          [  PF_COUNT_W-1:0]                 reported_r;
  logic          [  PF_COUNT_W-1:0]                 limit_r;
  logic          [  PF_COUNT_W-1:0]                 limit_nxt;
  logic          [  PF_COUNT_W-1:0]                 left_r;
  logic          [  PF_COUNT_W-1:0]                 left_nxt;
  logic                                             row_take;
  logic                                             mshr_ok;
  logic                                             finish;

  // List stream
  logic                                             list_row_valid;
  logic                                             fail_valid;
  logic          [  PF_COUNT_W-1:0]                 fail_pos;
  err_reason_e                                      fail_reason;
  logic                                             fail_valid_r;
  logic          [  PF_COUNT_W-1:0]                 fail_pos_r;
  err_reason_e                                      fail_reason_r;
  logic          [  PF_COUNT_W-1:0]                 limit_eff;
  logic                                             fail_apply;
  logic                                             fail_apply_r;
  logic          [  PF_COUNT_W-1:0]                 fail_cut_r;
  logic                                             reads_open;
  logic                                             rows_held;

  // Inputs, registered
  hint_acct_t                                       acct_r;
  logic                                             agen_busy_r;
  logic          [ CACHE_BANKS-1:0]                 outcome_valid_r;
  hint_outcome_t [ CACHE_BANKS-1:0]                 outcome_r;
  logic          [    PF_END_W-1:0]                 hint_end_r;
  logic                                             inputs_idle;

  // Sectors and counters
  logic          [PF_SECTORS_W-1:0]                 sectors_r;
  logic          [PF_SECTORS_W-1:0]                 sectors_added;
  logic          [PF_SECTORS_W-1:0]                 sectors_ended;
  logic          [BANK_COUNT_W-1:0]                 present_count;
  logic          [BANK_COUNT_W-1:0]                 fetched_count;
  logic          [BANK_COUNT_W-1:0]                 bank_dropped_count;
  logic          [     UNITS_W-1:0]                 owed_units_r;
  logic                                             owed_unit;
  logic          [  DROP_TERMS-1:0][ PF_OWED_W-1:0] drop_terms;
  logic          [   PF_OWED_W-1:0]                 drop_rows;
  logic          [  NUM_QUEUES-1:0]                 drop_mask_r;
  logic          [  PF_COUNT_W-1:0]                 replaced_count_r;
  logic          [  PF_COUNT_W-1:0]                 in_count_r;
  logic          [  PF_COUNT_W-1:0]                 run_cut;
  pf_count_t                                        count_r;

  // Error record
  logic                                             err_valid_r;
  err_event_t                                       err_r;

  // Drops seen this cycle
  always_comb begin
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      queue_drop[queue] = i_drop_queue[queue] || i_ways_write[queue];
      pend_drop[queue] = pend_valid_r[queue] && (queue_drop[queue]
          || (i_commit_valid && pend_cmd_r[queue].table_id == i_commit_table)
          || (i_cmd_valid && int'(i_cmd.queue) == queue));
    end
  end

  assign in_drop = i_cmd.dropped || queue_drop[i_cmd.queue]
      || (i_commit_valid && i_cmd.table_id == i_commit_table);
  assign in_keep = i_cmd_valid && !in_drop;

  assign run_drop = run_valid_r && !dropped_r && !finish
      && (queue_drop[run_ctx_r.queue]
      || (i_commit_valid && run_ctx_r.table_id == i_commit_table)
      || (i_cmd_valid && i_cmd.queue == run_ctx_r.queue));

  // Oldest pending command
  always_comb begin
    for (int entry = 0; entry < NUM_QUEUES; entry++) begin
      oldest[entry] = pend_valid_r[entry];
      for (int other = 0; other < NUM_QUEUES; other++) begin
        if (other != entry && pend_valid_r[other] && older_r[other][entry]) begin
          oldest[entry] = 1'b0;
        end
      end
    end
  end

  // The oldest command starts even when a drop meets it in the same cycle,
  // and is then dropped as it starts. This keeps the drop inputs off the
  // start enables.
  assign start = !run_valid_r && oldest != '0;
  assign start_drop = start && (oldest & pend_drop) != '0;

  always_comb begin
    start_cmd = '0;
    for (int entry = 0; entry < NUM_QUEUES; entry++) begin
      if (oldest[entry]) begin
        start_cmd = start_cmd | pend_cmd_r[entry];
      end
    end
  end

  // Pending table
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_valid_r <= '0;
      older_r <= '0;
    end else begin
      pend_valid_r <= pend_valid_r & ~pend_drop & ~(start ? oldest : '0);
      if (in_keep) begin
        pend_valid_r[i_cmd.queue] <= 1'b1;
        for (int entry = 0; entry < NUM_QUEUES; entry++) begin
          older_r[i_cmd.queue][entry] <= 1'b0;
          if (entry != int'(i_cmd.queue)) begin
            older_r[entry][i_cmd.queue] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (in_keep) begin
      pend_cmd_r[i_cmd.queue] <= i_cmd;
    end
  end

  // Hint sectors in flight and the sectors of the row at the head
  localparam int NEED_W = PF_SECTORS_W + 1;
  localparam int BYTES_W = 12;

  logic [   PF_SECTORS_W-1:0] claim_r;
  logic [   PF_SECTORS_W-1:0] claim_kept;
  logic [   PF_SECTORS_W-1:0] claim_added;
  logic [   PF_SECTORS_W-1:0] claim_ended;
  logic [        BYTES_W-1:0] span_bytes;
  logic [  ROW_SECTORS_W-1:0] span_sectors;
  logic [  SECTOR_OFFSET_W:0] row_end;
  logic [SECTOR_OFFSET_W-1:0] row_start;
  logic                       row_crosses;
  logic                       row_in_range;
  logic [  ROW_SECTORS_W-1:0] row_need;
  logic [         NEED_W-1:0] need_base;
  logic                       room_short;
  logic                       room_long;

  // Row shape of the running command. A row at sector offset zero covers
  // span_sectors + 1 sectors, and one more when its offset carries its last
  // byte into the next sector.
  assign span_bytes = row_bytes(run_ctx_r.tdesc.fmt, run_ctx_r.tdesc.dim) - 1'b1;
  assign span_sectors = ROW_SECTORS_W'(span_bytes >> SECTOR_OFFSET_W);

  // Sectors of the head row as nh_agen splits it. Only the offset of its
  // first byte matters, and base + row x stride modulo 64 needs just six
  // bits of each term.
  assign row_start = run_ctx_r.tdesc.base[SECTOR_OFFSET_W-1:0] + SECTOR_OFFSET_W'(
      o_row.row[SECTOR_OFFSET_W-1:0] * run_ctx_r.tdesc.stride[SECTOR_OFFSET_W-1:0]);
  assign row_end = {1'b0, row_start} + {1'b0, span_bytes[SECTOR_OFFSET_W-1:0]};
  assign row_crosses = row_end[SECTOR_OFFSET_W];
  assign row_in_range = o_row.row[INDEX_W-1:ROW_NUM_W] == '0
      && o_row.row[ROW_NUM_W-1:0] <= run_ctx_r.tdesc.last_row;
  assign row_need = row_in_range ? span_sectors + 1'b1 + ROW_SECTORS_W'(row_crosses) : '0;

  // Rows to nh_agen. A row goes only while the free count covers the
  // reserve, the row's own sectors and every hint sector claimed before it.
  // Its last sector then meets at least PF_RESERVE + 1 free at its bank,
  // unless demand or a refetch takes MSHRs first. The free count is compared
  // with both sector counts a row can have, so that the head row only picks
  // a result. An out-of-range row waits as if it were in range, which keeps
  // the 32-bit range compare off o_row_valid, but it claims nothing.
  assign need_base = NEED_W'(PF_RESERVE) + NEED_W'(claim_r);
  assign room_short = NEED_W'(i_mshr_free) >= need_base + NEED_W'(span_sectors) + NEED_W'(1);
  assign room_long = NEED_W'(i_mshr_free) >= need_base + NEED_W'(span_sectors) + NEED_W'(2);
  assign mshr_ok = row_crosses ? room_long : room_short;
  assign o_row_valid = list_row_valid && run_valid_r && !dropped_r && mshr_ok;
  assign row_take = o_row_valid && i_row_ready;

  // Rows are limited by the first failed list read, and cut to the rows
  // taken in the cycle after a drop, when no row can be taken. left_r is the
  // limit less the rows taken. A failed read is compared with the limit as
  // it will be once an earlier failure still in its register has applied, and
  // a failure seen after a drop changes nothing.
  assign limit_eff = fail_apply_r ? fail_pos_r : limit_r;
  assign fail_apply = fail_valid && !dropped_r && fail_pos < limit_eff;

  // The row take arrives late, from the gate on the head row, so it only
  // picks between two counts worked out without it.
  logic [PF_COUNT_W-1:0] left_kept;
  logic [PF_COUNT_W-1:0] left_taken;

  assign left_kept  = fail_apply_r ? left_r - fail_cut_r : left_r;
  assign left_taken = left_kept - 1'b1;

  always_comb begin
    limit_nxt = limit_r;
    left_nxt  = row_take ? left_taken : left_kept;
    if (start) begin
      limit_nxt = start_cmd.count;
      left_nxt  = start_cmd.count;
    end else if (cut_r) begin
      limit_nxt = taken_r;
      left_nxt  = '0;
    end else if (fail_apply_r) begin
      limit_nxt = fail_pos_r;
    end
  end

  // Rows cut from the running command. The cut ignores start, which comes
  // only while no command runs.
  always_comb begin
    run_cut = '0;
    if (cut_r) begin
      run_cut = left_r;
    end else if (fail_apply_r) begin
      run_cut = fail_cut_r;
    end
  end

  // Inputs registered
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acct_r <= '0;
      agen_busy_r <= 1'b0;
      outcome_valid_r <= '0;
      outcome_r <= '0;
      hint_end_r <= '0;
    end else begin
      acct_r <= i_acct;
      agen_busy_r <= i_agen_busy;
      outcome_valid_r <= i_outcome_valid;
      outcome_r <= i_outcome;
      hint_end_r <= i_hint_end;
    end
  end

  assign inputs_idle = acct_r == '0 && !agen_busy_r && outcome_valid_r == '0 && hint_end_r == '0;

  // Hint sectors sent and not yet present, dropped at the bank or ended in
  // nh_mshr. A fetched outcome moves a sector from a bank to an MSHR.
  always_comb begin
    present_count = '0;
    fetched_count = '0;
    bank_dropped_count = '0;
    for (int bank = 0; bank < CACHE_BANKS; bank++) begin
      present_count = present_count + BANK_COUNT_W'(outcome_valid_r[bank] && outcome_r[bank].present);
      fetched_count = fetched_count + BANK_COUNT_W'(outcome_valid_r[bank] && outcome_r[bank].fetched);
      bank_dropped_count = bank_dropped_count
          + BANK_COUNT_W'(outcome_valid_r[bank] && outcome_r[bank].dropped);
    end
  end

  assign sectors_added = PF_SECTORS_W'(acct_r.sectors_sent);
  assign sectors_ended = PF_SECTORS_W'(present_count) + PF_SECTORS_W'(bank_dropped_count)
      + PF_SECTORS_W'(hint_end_r);

  // Hint sectors claimed from the take of their row until the free count
  // shows what their lookup did. A bank's outcome comes a cycle after its
  // MSHR take, and i_mshr_free shows the take two cycles after it, so a
  // fetched sector leaves the claim in the cycle after that, one cycle late
  // on purpose. Present and dropped sectors leave with it, and flushed ones
  // as nh_agen reports them.
  assign claim_added = row_take ? PF_SECTORS_W'(row_need) : '0;
  assign claim_ended = PF_SECTORS_W'(present_count) + PF_SECTORS_W'(fetched_count)
      + PF_SECTORS_W'(bank_dropped_count) + PF_SECTORS_W'(acct_r.sectors_flushed);
  assign claim_kept = claim_r - claim_ended;

  // Finish
  assign finish = run_valid_r && !cut_r && left_r == '0 && reported_r == taken_r
      && inputs_idle && sectors_r == '0 && !reads_open && !rows_held && !fail_valid_r && !err_valid_r;

  // Running command
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_valid_r <= 1'b0;
      dropped_r <= 1'b0;
      flush_r <= 1'b0;
      cut_r <= 1'b0;
      record_done_r <= 1'b0;
      taken_r <= '0;
      reported_r <= '0;
      limit_r <= '0;
      left_r <= '0;
      sectors_r <= '0;
      claim_r <= '0;
    end else begin
      flush_r <= run_drop;
      cut_r <= run_drop || start_drop;
      limit_r <= limit_nxt;
      left_r <= left_nxt;
      sectors_r <= sectors_r + sectors_added - sectors_ended;
      claim_r <= row_take ? claim_kept + PF_SECTORS_W'(row_need) : claim_kept;
      if (start) begin
        run_valid_r <= 1'b1;
        dropped_r <= start_drop;
        record_done_r <= 1'b0;
        taken_r <= '0;
        reported_r <= '0;
      end else begin
        if (finish) begin
          run_valid_r <= 1'b0;
        end
        if (run_drop) begin
          dropped_r <= 1'b1;
        end
        if (fail_valid_r) begin
          record_done_r <= 1'b1;
        end
        taken_r <= row_take ? taken_r + 1'b1 : taken_r;
        reported_r <= reported_r + PF_COUNT_W'(acct_r.looked_up) + PF_COUNT_W'(acct_r.skipped);
      end
    end
  end

  // Context held from start to finish. It is reset because other units
  // read it without looking at o_running.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_ctx_r   <= '0;
      run_count_r <= '0;
    end else if (start) begin
      run_ctx_r.queue <= start_cmd.queue;
      run_ctx_r.tag <= start_cmd.tag;
      run_ctx_r.table_id <= start_cmd.table_id;
      run_ctx_r.tdesc <= start_cmd.tdesc;
      run_ctx_r.cache_ways <= start_cmd.cache_ways;
      run_count_r <= start_cmd.count;
    end
  end

  // Pending commands are stored only when not dropped
  assign unused_start_dropped = start_cmd.dropped;

  assign o_running = run_valid_r;
  assign o_ctx = run_ctx_r;
  assign o_flush = flush_r;

  nh_pf_list #(
      .RING_BEATS (RING_BEATS),
      .BURST_BEATS(BURST_BEATS),
      .READS      (READS)
  ) u_list (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_start         (start),
      .i_addr          (start_cmd.list_addr),
      .i_idx64         (start_cmd.idx64),
      .i_count         (start_cmd.count),
      .i_stop          (dropped_r),
      .i_clear         (finish),
      .o_list_req_valid(o_list_req_valid),
      .i_list_req_ready(i_list_req_ready),
      .o_list_req      (o_list_req),
      .i_list_rsp_valid(i_list_rsp_valid),
      .i_list_rsp      (i_list_rsp),
      .o_row_valid     (list_row_valid),
      .i_row_take      (row_take),
      .o_row           (o_row),
      .o_fail_valid    (fail_valid),
      .o_fail_pos      (fail_pos),
      .o_fail_reason   (fail_reason),
      .o_reads_open    (reads_open),
      .o_rows_held     (rows_held)
  );

  // A failed list read takes effect in the next cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fail_valid_r <= 1'b0;
      fail_pos_r <= '0;
      fail_reason_r <= ERR_NONE;
      fail_apply_r <= 1'b0;
      fail_cut_r <= '0;
    end else begin
      fail_apply_r <= fail_apply;
      fail_cut_r <= limit_eff - fail_pos;
      fail_valid_r <= fail_valid;
      fail_pos_r <= fail_pos;
      fail_reason_r <= fail_reason;
    end
  end

  // Dropped pending and incoming commands, whose counts are summed in the
  // next cycle. A replaced command's count is kept apart, since its entry
  // is overwritten.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drop_mask_r <= '0;
      replaced_count_r <= '0;
      in_count_r <= '0;
    end else begin
      drop_mask_r <= pend_drop & ~(start ? oldest : '0);
      replaced_count_r <= '0;
      in_count_r <= '0;
      if (in_keep) begin
        drop_mask_r[i_cmd.queue] <= 1'b0;
        if (pend_valid_r[i_cmd.queue] && !(start && oldest[i_cmd.queue])) begin
          replaced_count_r <= pend_cmd_r[i_cmd.queue].count;
        end
      end
      if (i_cmd_valid && in_drop) begin
        in_count_r <= i_cmd.count;
      end
    end
  end

  // Dropped rows, summed in a tree
  always_comb begin
    drop_terms = '0;
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      if (drop_mask_r[queue]) begin
        drop_terms[queue] = PF_OWED_W'(pend_cmd_r[queue].count);
      end
    end
    drop_terms[NUM_QUEUES]   = PF_OWED_W'(replaced_count_r);
    drop_terms[NUM_QUEUES+1] = PF_OWED_W'(in_count_r);
    drop_terms[NUM_QUEUES+2] = PF_OWED_W'(run_cut);
    for (int level = 0; level < DROP_LEVELS; level++) begin
      for (int node = 0; node < (DROP_TERMS >> (level + 1)); node++) begin
        drop_terms[node] = drop_terms[2*node] + drop_terms[2*node+1];
      end
    end
    drop_rows = drop_terms[0];
  end

  // The counter port takes 17 bits a cycle. We send the low 16 bits of each
  // sum at once and keep its higher bits as units of 65,536 rows, sent one a
  // cycle in bit 16, so that no wide adder follows the tree. A drop of more
  // than one full command therefore reaches the counter over a few cycles,
  // while o_busy stays high.
  assign owed_unit = owed_units_r != '0;

  // Counter increments
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owed_units_r <= '0;
      count_r <= '0;
    end else begin
      owed_units_r <= owed_units_r - UNITS_W'(owed_unit) + drop_rows[PF_OWED_W-1:PF_COUNT_W];
      count_r.rows <= acct_r.looked_up;
      count_r.skipped <= acct_r.skipped;
      count_r.rows_dropped <= {owed_unit, drop_rows[PF_COUNT_W-1:0]};
      count_r.present <= 2'(present_count);
      count_r.fetched <= 2'(fetched_count);
      count_r.dropped <= (ROW_SECTORS_W + 1)'(acct_r.sectors_flushed)
          + (ROW_SECTORS_W + 1)'(bank_dropped_count);
    end
  end

  assign o_count = count_r;
  assign o_busy  = pend_valid_r != '0 || run_valid_r || drop_mask_r != '0
      || replaced_count_r != '0 || in_count_r != '0 || owed_unit;

  // List read record
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_valid_r <= 1'b0;
      err_r <= '0;
    end else if (fail_valid_r && !record_done_r) begin
      err_valid_r <= 1'b1;
      err_r.reason <= fail_reason_r;
      err_r.queue <= run_ctx_r.queue;
      err_r.job_tag <= run_ctx_r.tag;
      err_r.bag <= '0;
      err_r.table_id <= run_ctx_r.table_id;
      err_r.index <= INDEX_W'(fail_pos_r);
    end else if (i_err_ready) begin
      err_valid_r <= 1'b0;
    end
  end

  assign o_err_valid = err_valid_r;
  assign o_err_event = err_r;

`ifndef SYNTHESIS
  a_oldest_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      oldest
  ) && (pend_valid_r != '0) == (oldest != '0))
  else $error("nh_pf: hand-off order names no single oldest command");

  a_one_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start |-> !run_valid_r)
  else $error("nh_pf: a command started beside the running one");

  a_finish_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) finish |=> !run_valid_r && !finish)
  else $error("nh_pf: a command finished twice");

  a_sectors_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      {1'b0, sectors_r} + {1'b0, sectors_added} >= {1'b0, sectors_ended})
  else $error("nh_pf: more hint sectors ended than were sent");

  a_sectors_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      {1'b0, sectors_r} + {1'b0, sectors_added} < (PF_SECTORS_W + 1)'(1 << PF_SECTORS_W))
  else $error("nh_pf: hint sector count overflow");

  a_sectors_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !run_valid_r |-> sectors_r == '0 && sectors_added == '0 && sectors_ended == '0)
  else $error("nh_pf: hint sector activity with no running command");

  a_claim_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      {1'b0, claim_r} + {1'b0, claim_added} >= {1'b0, claim_ended})
  else $error("nh_pf: more hint sectors left the claim than were claimed");

  a_claim_within_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) row_take |-> int'(claim_r) + int'(row_need)
      <= NUM_MSHRS - PF_RESERVE)
  else $error("nh_pf: hint sectors claimed beyond the MSHRs left to hints");

  a_claim_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !run_valid_r || finish |-> claim_r == '0 && claim_added == '0 && claim_ended == '0)
  else $error("nh_pf: hint sectors claimed with no running command");

  a_left :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) run_valid_r |-> left_r == limit_r - taken_r)
  else $error("nh_pf: rows left disagree with the limit and the rows taken");

  a_rows_accounted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      run_valid_r |-> reported_r <= taken_r && taken_r <= limit_r && limit_r <= run_count_r)
  else $error("nh_pf: rows taken and dropped exceed the command's count");

  a_report_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      acct_r.looked_up || acct_r.skipped |-> run_valid_r
      && int'(reported_r) + int'(acct_r.looked_up) + int'(acct_r.skipped) <= int'(taken_r))
  else $error("nh_pf: a row reported that nh_agen never took");

  a_row_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_row_valid |-> o_row.pos == taken_r && taken_r < limit_r && mshr_ok)
  else $error("nh_pf: row out of order, past the limit or without the reserve");

  a_no_row_after_drop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) run_drop |=> !o_row_valid && o_flush)
  else $error("nh_pf: row sent after a drop, or no flush");

  a_no_row_after_start_drop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start_drop |=> !o_row_valid && !o_flush)
  else $error("nh_pf: row sent by a command dropped as it started");

  a_flush_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_flush |-> run_valid_r && dropped_r)
  else $error("nh_pf: flush with no dropped running command");

  a_ctx_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      run_valid_r && !finish |=> run_valid_r && $stable(
      o_ctx
  ))
  else $error("nh_pf: context changed while running");

  a_fail_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fail_valid |-> run_valid_r)
  else $error("nh_pf: list read failed with no running command");

  for (genvar bank = 0; bank < CACHE_BANKS; bank++) begin : g_outcome_checks
    a_outcome_onehot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) outcome_valid_r[bank] |-> $onehot(
        outcome_r[bank]
    ))
    else $error("nh_pf: hint outcome not one-hot");
  end

  a_record_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_err_valid && !i_err_ready |=> o_err_valid && $stable(
      o_err_event
  ))
  else $error("nh_pf: record changed before it was taken");

  a_record_of_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_err_valid |-> run_valid_r && record_done_r && !start)
  else $error("nh_pf: record outlived its command");

  a_owed_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(owed_units_r) + int'(drop_rows[PF_OWED_W-1:PF_COUNT_W]) < 1 << UNITS_W)
  else $error("nh_pf: dropped rows owed beyond what the unit can hold");

  a_busy_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !o_busy |-> !reads_open && !rows_held && !o_err_valid)
  else $error("nh_pf: idle with a list read, row or record left");
`endif

endmodule
