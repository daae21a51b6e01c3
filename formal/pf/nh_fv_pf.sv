// Formal harness for nh_pf against a shadow of its commands, list reads, rows
// and hint sectors
module nh_fv_pf
  import nh_pkg::*;
#(
    parameter bit HELPERS = 1'b1,
    parameter bit DATA = 1'b1,
    parameter int COUNT_MAX = (1 << PF_COUNT_W) - 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Hand-off and drops
    input logic                  i_cmd_valid,
    input pf_cmd_t               i_cmd,
    input logic [NUM_QUEUES-1:0] i_drop_queue,
    input logic [NUM_QUEUES-1:0] i_ways_write,
    input logic                  i_commit_valid,
    input logic [   TABLE_W-1:0] i_commit_table,

    // Control memory choices
    input logic       i_req_ready,
    input logic       i_rsp_valid,
    input logic [1:0] i_rsp_pick,
    input rd_err_e    i_rsp_err,

    // nh_agen choices
    input logic       i_row_ready,
    input logic       i_report,
    input logic [1:0] i_sectors_sent,
    input logic [2:0] i_sectors_flushed,

    // Bank and MSHR choices
    input logic [CACHE_BANKS-1:0]      i_outcome_valid,
    input logic [CACHE_BANKS-1:0][1:0] i_outcome_kind,
    input logic [         MSHR_W:0]    i_mshr_free,
    input logic [       PF_END_W-1:0]  i_hint_end,
    input logic                        i_err_ready
);

  localparam int READS = 4;
  localparam int READ_W = 2;
  localparam int ID_W = 8;
  localparam int AGEN_ROWS = 4;
  localparam int AGEN_W = 8;
  localparam int AGEN_CAP = 120;
  localparam int OUT_W = MSHR_W + 2;
  localparam int OUT_CAP = (1 << OUT_W) - 8;
  localparam int POS_W = PF_COUNT_W + 1;
  localparam int OWED_W = PF_COUNT_W + 8;
  localparam int LIST_WORDS = CTRL_DATA_W / 32;

  // The memory holds, at every word address, the number of the command that
  // read it and the address itself, so a row from another command's list or
  // from the wrong place shows in its value
  function automatic logic [31:0] list_word(input logic [ID_W-1:0] id, input logic [ADDR_W-1:0] addr);
    return {id, addr[25:2]};
  endfunction

  function automatic logic [ADDR_W-1:0] element_addr(input pf_cmd_t cmd, input logic [PF_COUNT_W-1:0] pos);
    return cmd.list_addr + (cmd.idx64 ? ADDR_W'(pos) << 3 : ADDR_W'(pos) << 2);
  endfunction

  function automatic logic [INDEX_W-1:0] element(input logic [ID_W-1:0] id, input pf_cmd_t cmd,
                                                 input logic [PF_COUNT_W-1:0] pos);
    logic [ADDR_W-1:0] addr;
    logic [    31:0] low;
    addr = element_addr(cmd, pos);
    low  = list_word(id, addr);
    if (cmd.idx64) begin
      return {list_word(id, addr + ADDR_W'(4)), low};
    end
    return {{32{low[31]}}, low};
  endfunction

  // First list position of a read that starts at addr. Only the first read
  // of a list can start before it, by less than a beat. Addresses wrap at
  // 2^48, as the unit's do.
  function automatic logic [POS_W-1:0] first_pos(input pf_cmd_t cmd, input logic [ADDR_W-1:0] addr);
    logic [ADDR_W-1:0] offset;
    offset = addr - cmd.list_addr;
    if (cmd.list_addr - addr < ADDR_W'(32)) begin
      return '0;
    end
    return POS_W'(cmd.idx64 ? offset >> 3 : offset >> 2);
  endfunction

  // A committed descriptor has a known format and D from 4 to 512
  function automatic logic tdesc_ok(input table_desc_t tdesc);
    return 3'(tdesc.fmt) <= 3'(FMT_FP8_E5M2) && tdesc.dim >= DIM_W'(4) && tdesc.dim <= DIM_W'(512);
  endfunction

  // Sectors that nh_agen makes of a row: those that bytes [base + row x
  // stride, + row size) overlap, none for a row out of range. The sector
  // offset of the first byte needs only the low bits of each term.
  function automatic logic [AGEN_W-1:0] row_need(input table_desc_t tdesc, input logic [INDEX_W-1:0] row);
    logic [       5:0] offset;
    logic [AGEN_W+5:0] end_byte;
    // A negative row is above every LAST_ROW as an unsigned number
    if (row > INDEX_W'(tdesc.last_row)) begin
      return '0;
    end
    offset = 6'(tdesc.base) + 6'(row) * 6'(tdesc.stride);
    end_byte = (AGEN_W + 6)'(offset) + (AGEN_W + 6)'(row_bytes(tdesc.fmt, tdesc.dim)) + (AGEN_W + 6)'(63);
    return AGEN_W'(end_byte >> 6);
  endfunction

  // Unit under proof
  logic                            list_req_valid;
  logic                            list_req_ready;
  ctrl_rd_req_t                    list_req;
  logic                            list_rsp_valid;
  ctrl_rd_rsp_t                    list_rsp;
  logic                            row_valid;
  logic                            row_ready;
  hint_row_t                       row;
  logic                            running;
  pf_ctx_t                         ctx;
  logic                            flush;
  hint_acct_t                      acct;
  logic                            agen_busy;
  logic          [CACHE_BANKS-1:0] outcome_valid;
  hint_outcome_t [CACHE_BANKS-1:0] outcome;
  logic          [   PF_END_W-1:0] hint_end;
  logic          [       MSHR_W:0] mshr_free;
  pf_count_t                       count;
  logic                            busy;
  logic                            err_valid;
  logic                            err_ready;
  err_event_t                      err_event;

  nh_pf u_dut (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_cmd_valid     (i_cmd_valid),
      .i_cmd           (i_cmd),
      .i_drop_queue    (i_drop_queue),
      .i_ways_write    (i_ways_write),
      .i_commit_valid  (i_commit_valid),
      .i_commit_table  (i_commit_table),
      .o_list_req_valid(list_req_valid),
      .i_list_req_ready(list_req_ready),
      .o_list_req      (list_req),
      .i_list_rsp_valid(list_rsp_valid),
      .i_list_rsp      (list_rsp),
      .o_row_valid     (row_valid),
      .i_row_ready     (row_ready),
      .o_row           (row),
      .o_running       (running),
      .o_ctx           (ctx),
      .o_flush         (flush),
      .i_acct          (acct),
      .i_agen_busy     (agen_busy),
      .i_outcome_valid (outcome_valid),
      .i_outcome       (outcome),
      .i_mshr_free     (mshr_free),
      .i_hint_end      (hint_end),
      .o_count         (count),
      .o_busy          (busy),
      .o_err_valid     (err_valid),
      .i_err_ready     (err_ready),
      .o_err_event     (err_event)
  );

  // Start and finish as the unit marks them, and the end of a failed list
  // read as the unit sees it
  logic                  dut_start;
  logic [NUM_QUEUES-1:0] dut_start_pick;
  logic                  dut_finish;

  assign dut_start = u_dut.start;
  assign dut_start_pick = u_dut.oldest;
  assign dut_finish = u_dut.finish;

  logic [QUEUE_W-1:0] start_queue;

  always_comb begin
    start_queue = '0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (dut_start_pick[q]) begin
        start_queue = QUEUE_W'(q);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Shadow of the commands held: one pending per queue and the running one
  // ---------------------------------------------------------------------------

  logic    [NUM_QUEUES-1:0]                 pend_valid_r;
  pf_cmd_t [NUM_QUEUES-1:0]                 pend_cmd_r;
  logic    [NUM_QUEUES-1:0][      ID_W-1:0] pend_id_r;
  // older_r[q][r]: the pending command of q was handed off before that of r
  logic    [NUM_QUEUES-1:0][NUM_QUEUES-1:0] older_r;
  logic    [      ID_W-1:0]                 next_id_r;

  logic                  run_valid_r;
  pf_cmd_t               run_cmd_r;
  logic    [ ID_W-1:0]   run_id_r;
  logic                  run_dropped_r;
  logic                  flush_due_r;
  logic    [POS_W-1:0]   run_taken_r;
  logic    [POS_W-1:0]   run_reported_r;
  logic    [POS_W-1:0]   run_limit_r;
  logic                  run_failed_r;
  rd_err_e               run_fail_err_r;

  // Drop causes of this cycle
  logic [NUM_QUEUES-1:0] queue_drop;
  logic [NUM_QUEUES-1:0] pend_drop;
  logic                  cmd_stale;
  logic                  run_cause;

  always_comb begin
    queue_drop = i_drop_queue | i_ways_write;
    if (i_cmd_valid) begin
      queue_drop[i_cmd.queue] = 1'b1;
    end
    for (int q = 0; q < NUM_QUEUES; q++) begin
      pend_drop[q] = pend_valid_r[q]
          && (queue_drop[q] || (i_commit_valid && pend_cmd_r[q].table_id == i_commit_table));
    end
    cmd_stale = i_cmd.dropped || i_drop_queue[i_cmd.queue] || i_ways_write[i_cmd.queue]
        || (i_commit_valid && i_cmd.table_id == i_commit_table);
    run_cause = run_valid_r && !run_dropped_r && !dut_finish
        && (queue_drop[run_cmd_r.queue] || (i_commit_valid && run_cmd_r.table_id == i_commit_table));
  end

  // Oldest pending command by hand-off order
  logic [NUM_QUEUES-1:0] oldest;

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      oldest[q] = pend_valid_r[q];
      for (int r = 0; r < NUM_QUEUES; r++) begin
        if (r != q && pend_valid_r[r] && older_r[r][q]) begin
          oldest[q] = 1'b0;
        end
      end
    end
  end

  // Rows and reports of this cycle
  logic row_take;

  assign row_take = row_valid && row_ready;

  // Rows a failed list read ending now keeps from the running command
  logic             read_fail_end;
  logic [POS_W-1:0] fail_pos;
  rd_err_e          fail_err;
  logic [POS_W-1:0] limit_nxt;

  always_comb begin
    limit_nxt = run_limit_r;
    if (run_cause) begin
      limit_nxt = run_taken_r + POS_W'(row_take);
    end else if (read_fail_end && fail_pos < run_limit_r) begin
      limit_nxt = fail_pos;
    end
  end

  // Rows owed to PF_ROWS_DROPPED and not yet counted there
  logic [OWED_W-1:0] owed_r;
  logic [OWED_W-1:0] owed_add;
  logic [OWED_W-1:0] owed_nxt;

  always_comb begin
    owed_add = '0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (pend_drop[q]) begin
        owed_add += OWED_W'(pend_cmd_r[q].count);
      end
    end
    if (i_cmd_valid && cmd_stale) begin
      owed_add += OWED_W'(i_cmd.count);
    end
    if (run_valid_r) begin
      owed_add += OWED_W'(run_limit_r - limit_nxt);
    end
    owed_nxt = owed_r + owed_add - OWED_W'(count.rows_dropped);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_valid_r <= '0;
      older_r <= '0;
      next_id_r <= '0;
      run_valid_r <= 1'b0;
      run_dropped_r <= 1'b0;
      flush_due_r <= 1'b0;
      run_taken_r <= '0;
      run_reported_r <= '0;
      run_limit_r <= '0;
      run_failed_r <= 1'b0;
      owed_r <= '0;
    end else begin
      owed_r <= owed_nxt;

      // Pending table
      pend_valid_r <= pend_valid_r & ~pend_drop & ~(dut_start ? dut_start_pick : '0);
      if (i_cmd_valid) begin
        next_id_r <= next_id_r + 1'b1;
        if (!cmd_stale) begin
          pend_valid_r[i_cmd.queue] <= 1'b1;
          pend_cmd_r[i_cmd.queue] <= i_cmd;
          pend_id_r[i_cmd.queue] <= next_id_r;
          for (int r = 0; r < NUM_QUEUES; r++) begin
            older_r[i_cmd.queue][r] <= 1'b0;
            if (r != int'(i_cmd.queue)) begin
              older_r[r][i_cmd.queue] <= 1'b1;
            end
          end
        end
      end

      // Running command
      flush_due_r <= run_cause;
      run_limit_r <= limit_nxt;
      run_taken_r <= run_taken_r + POS_W'(row_take);
      run_reported_r <= run_reported_r + POS_W'(acct.looked_up) + POS_W'(acct.skipped);
      if (run_cause) begin
        run_dropped_r <= 1'b1;
      end
      if (read_fail_end && !run_failed_r) begin
        run_failed_r   <= 1'b1;
        run_fail_err_r <= fail_err;
      end
      if (dut_finish) begin
        run_valid_r <= 1'b0;
      end
      if (dut_start) begin
        run_valid_r <= 1'b1;
        run_cmd_r <= pend_cmd_r[start_queue];
        run_id_r <= pend_id_r[start_queue];
        run_dropped_r <= pend_drop[start_queue];
        run_taken_r <= '0;
        run_reported_r <= '0;
        run_limit_r <= pend_drop[start_queue] ? '0 : POS_W'(pend_cmd_r[start_queue].count);
        run_failed_r <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Control memory: every list read it took, until its last beat, answered
  // in any order and with the beats of different reads interleaved
  // ---------------------------------------------------------------------------

  logic    [READS-1:0]                 mem_valid_r;
  logic    [READS-1:0][CTRL_TAG_W-1:0] mem_tag_r;
  logic    [READS-1:0][    ADDR_W-1:0] mem_addr_r;
  logic    [READS-1:0][    ADDR_W-1:0] mem_first_r;
  logic    [READS-1:0][    ADDR_W-1:0] mem_end_r;
  logic    [READS-1:0][           4:0] mem_left_r;
  logic    [READS-1:0][      ID_W-1:0] mem_id_r;
  rd_err_e [READS-1:0]                 mem_err_r;

  logic              mem_room;
  logic [READ_W-1:0] mem_free;
  logic [READ_W-1:0] pick;
  logic              req_take;
  logic              beat_bad;

  always_comb begin
    mem_room = 1'b0;
    mem_free = '0;
    for (int e = READS - 1; e >= 0; e--) begin
      if (!mem_valid_r[e]) begin
        mem_room = 1'b1;
        mem_free = READ_W'(e);
      end
    end
  end

  assign pick = i_rsp_pick;

  assign list_req_ready = i_req_ready && mem_room;
  assign req_take = list_req_valid && list_req_ready;
  assign list_rsp_valid = i_rsp_valid && mem_valid_r[pick];

  always_comb begin
    list_rsp = '0;
    list_rsp.tag = mem_tag_r[pick];
    if (i_rsp_err == RD_TIMEOUT) begin
      list_rsp.err  = RD_TIMEOUT;
      list_rsp.last = 1'b1;
    end else begin
      list_rsp.err  = i_rsp_err;
      list_rsp.last = mem_left_r[pick] == 5'd1;
      for (int w = 0; w < LIST_WORDS; w++) begin
        if (DATA) begin
          list_rsp.data[32*w+:32] = list_word(mem_id_r[pick], mem_addr_r[pick] + ADDR_W'(4 * w));
        end
      end
    end
  end

  assign beat_bad = list_rsp.err != RD_OK;
  assign read_fail_end = list_rsp_valid && list_rsp.last && (mem_err_r[pick] != RD_OK || beat_bad);
  assign fail_pos = first_pos(run_cmd_r, mem_first_r[pick]);
  assign fail_err = mem_err_r[pick] != RD_OK ? mem_err_r[pick] : list_rsp.err;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mem_valid_r <= '0;
    end else begin
      if (list_rsp_valid) begin
        mem_addr_r[pick] <= mem_addr_r[pick] + ADDR_W'(32);
        mem_left_r[pick] <= mem_left_r[pick] - 1'b1;
        if (beat_bad && mem_err_r[pick] == RD_OK) begin
          mem_err_r[pick] <= list_rsp.err;
        end
        if (list_rsp.last) begin
          mem_valid_r[pick] <= 1'b0;
        end
      end
      if (req_take) begin
        mem_valid_r[mem_free] <= 1'b1;
        mem_tag_r[mem_free] <= list_req.tag;
        mem_addr_r[mem_free] <= list_req.addr;
        mem_first_r[mem_free] <= list_req.addr;
        mem_end_r[mem_free] <= list_req.addr + ((ADDR_W'(list_req.len) + ADDR_W'(1)) << 5);
        mem_left_r[mem_free] <= 5'(list_req.len) + 5'd1;
        mem_id_r[mem_free] <= run_id_r;
        mem_err_r[mem_free] <= RD_OK;
      end
    end
  end

  // A row is used only once its whole read has ended clean
  logic row_read_open;

  always_comb begin
    row_read_open = 1'b0;
    for (int e = 0; e < READS; e++) begin
      if (mem_valid_r[e] && first_pos(run_cmd_r, mem_first_r[e]) <= POS_W'(row.pos)
          && POS_W'(row.pos) < first_pos(run_cmd_r, mem_end_r[e])) begin
        row_read_open = 1'b1;
      end
    end
  end

  // A request rises only for a running command that has not been dropped,
  // or in the cycle after its drop when it was formed before
  logic             req_held_r;
  logic             fail_end_d1_r;
  logic [POS_W-1:0] fail_pos_d1_r;
  logic             record_due_r;
  logic             start_drop_d1_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_held_r <= 1'b0;
      fail_end_d1_r <= 1'b0;
      record_due_r <= 1'b0;
      start_drop_d1_r <= 1'b0;
    end else begin
      req_held_r <= list_req_valid && !list_req_ready;
      fail_end_d1_r <= read_fail_end;
      record_due_r <= read_fail_end && !run_failed_r;
      start_drop_d1_r <= dut_start && (pend_drop & dut_start_pick) != '0;
    end
  end

  always_ff @(posedge i_clk) begin
    fail_pos_d1_r <= fail_pos;
  end

  // ---------------------------------------------------------------------------
  // nh_agen, the banks and the MSHRs: rows taken and not yet reported,
  // sectors of looked-up rows not yet sent, sectors in a bank and in an MSHR
  // ---------------------------------------------------------------------------

  logic [          2:0]             agen_rows_r;
  logic [AGEN_ROWS-1:0][AGEN_W-1:0] agen_need_r;
  logic [AGEN_ROWS-1:0]             agen_skip_r;
  logic [   AGEN_W-1:0]             agen_sectors_r;
  logic [   AGEN_W-1:0]             agen_queued;
  logic [    OUT_W-1:0]             bank_sectors_r;
  logic [    OUT_W-1:0]             mshr_sectors_r;
  logic [    OUT_W-1:0]             outstanding;
  logic [      OUT_W:0]             claimed;
  logic [   AGEN_W-1:0]             take_need;
  logic [   AGEN_W-1:0]             sendable;
  logic [          1:0]             decided;
  logic [          1:0]             fetched;
  logic [          1:0]             present;
  logic [          1:0]             bank_dropped;

  assign outstanding = bank_sectors_r + mshr_sectors_r;
  assign row_ready = i_row_ready && agen_rows_r < 3'(AGEN_ROWS);
  assign agen_busy = agen_rows_r != '0 || agen_sectors_r != '0;
  assign take_need = row_need(run_cmd_r.tdesc, row.row);

  // Sectors of rows nh_agen holds and has not reported, and every hint
  // sector from nh_agen to its bank's decision, which no free count shows
  always_comb begin
    agen_queued = '0;
    for (int e = 0; e < AGEN_ROWS; e++) begin
      if (3'(e) < agen_rows_r) begin
        agen_queued += agen_need_r[e];
      end
    end
  end

  assign claimed = (OUT_W + 1)'(agen_queued) + (OUT_W + 1)'(agen_sectors_r) + (OUT_W + 1)'(bank_sectors_r);
  assign mshr_free = i_mshr_free;
  assign err_ready = i_err_ready;

  always_comb begin
    acct = '0;
    acct.looked_up = i_report && agen_rows_r != '0 && !agen_skip_r[0]
        && agen_sectors_r <= AGEN_W'(AGEN_CAP);
    acct.skipped = i_report && agen_rows_r != '0 && agen_skip_r[0];
    sendable = outstanding < OUT_W'(OUT_CAP) ? agen_sectors_r : '0;
    acct.sectors_sent = i_sectors_sent == 2'd3 ? 2'd2 : i_sectors_sent;
    if (AGEN_W'(acct.sectors_sent) > sendable) begin
      acct.sectors_sent = 2'(sendable);
    end
    if (run_dropped_r) begin
      acct.sectors_flushed = ROW_SECTORS_W'(i_sectors_flushed);
      if (AGEN_W'(i_sectors_flushed) > agen_sectors_r - AGEN_W'(acct.sectors_sent)) begin
        acct.sectors_flushed = ROW_SECTORS_W'(agen_sectors_r - AGEN_W'(acct.sectors_sent));
      end
    end
  end

  always_comb begin
    outcome_valid = '0;
    outcome = '0;
    decided = '0;
    fetched = '0;
    present = '0;
    bank_dropped = '0;
    for (int b = 0; b < CACHE_BANKS; b++) begin
      if (i_outcome_valid[b] && bank_sectors_r > OUT_W'(decided)) begin
        outcome_valid[b] = 1'b1;
        outcome[b].present = i_outcome_kind[b] == 2'd0;
        outcome[b].fetched = i_outcome_kind[b] == 2'd1;
        outcome[b].dropped = i_outcome_kind[b] >= 2'd2;
        decided += 2'd1;
        fetched += 2'(outcome[b].fetched);
        present += 2'(outcome[b].present);
        bank_dropped += 2'(outcome[b].dropped);
      end
    end
    hint_end = i_hint_end;
    if (OUT_W'(hint_end) > mshr_sectors_r) begin
      hint_end = PF_END_W'(mshr_sectors_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      agen_rows_r <= '0;
      agen_sectors_r <= '0;
      bank_sectors_r <= '0;
      mshr_sectors_r <= '0;
    end else begin
      agen_rows_r <= agen_rows_r + 3'(row_take) - 3'(acct.looked_up) - 3'(acct.skipped);
      agen_sectors_r <= agen_sectors_r + (acct.looked_up ? agen_need_r[0] : '0)
          - AGEN_W'(acct.sectors_sent) - AGEN_W'(acct.sectors_flushed);
      bank_sectors_r <= bank_sectors_r + OUT_W'(acct.sectors_sent) - OUT_W'(decided);
      mshr_sectors_r <= mshr_sectors_r + OUT_W'(fetched) - OUT_W'(hint_end);
    end
  end

  // Rows nh_agen holds, oldest first, with their sectors and range
  always_ff @(posedge i_clk) begin
    logic [2:0] last;
    if (!i_rst_n) begin
      agen_need_r <= '0;
      agen_skip_r <= '0;
    end else begin
      last = agen_rows_r;
      if (acct.looked_up || acct.skipped) begin
        for (int e = 0; e < AGEN_ROWS - 1; e++) begin
          agen_need_r[e] <= agen_need_r[e+1];
          agen_skip_r[e] <= agen_skip_r[e+1];
        end
        last = agen_rows_r - 1'b1;
      end
      if (row_take) begin
        agen_need_r[2'(last)] <= take_need;
        agen_skip_r[2'(last)] <= row.row > INDEX_W'(run_cmd_r.tdesc.last_row);
      end
    end
  end

  // Counter increments of the last two cycles, which the unit passes on
  // registered twice
  pf_count_t count_d1_r;
  pf_count_t count_d2_r;
  pf_count_t count_now;

  always_comb begin
    count_now = '0;
    count_now.rows = acct.looked_up;
    count_now.skipped = acct.skipped;
    count_now.present = present;
    count_now.fetched = fetched;
    count_now.dropped = (ROW_SECTORS_W + 1)'(acct.sectors_flushed) + (ROW_SECTORS_W + 1)'(bank_dropped);
  end

  hint_acct_t                      acct_d1_r;
  logic                            agen_busy_d1_r;
  logic          [CACHE_BANKS-1:0] outcome_valid_d1_r;
  hint_outcome_t [CACHE_BANKS-1:0] outcome_d1_r;
  logic          [   PF_END_W-1:0] hint_end_d1_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_d1_r <= '0;
      count_d2_r <= '0;
      acct_d1_r <= '0;
      agen_busy_d1_r <= 1'b0;
      outcome_valid_d1_r <= '0;
      outcome_d1_r <= '0;
      hint_end_d1_r <= '0;
    end else begin
      count_d1_r <= count_now;
      count_d2_r <= count_d1_r;
      acct_d1_r <= acct;
      agen_busy_d1_r <= agen_busy;
      outcome_valid_d1_r <= outcome_valid;
      outcome_d1_r <= outcome;
      hint_end_d1_r <= hint_end;
    end
  end

  // ---------------------------------------------------------------------------
  // Record of the first failed list read of the running command
  // ---------------------------------------------------------------------------

  logic       record_take;
  logic       record_owed_r;
  err_event_t record_r;

  assign record_take = err_valid && err_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      record_owed_r <= 1'b0;
    end else begin
      if (record_take) begin
        record_owed_r <= 1'b0;
      end
      if (read_fail_end && !run_failed_r) begin
        record_owed_r <= 1'b1;
        record_r.reason <= fail_err == RD_TIMEOUT ? ERR_CSR_TIMEOUT : ERR_CSR_READ;
        record_r.queue <= run_cmd_r.queue;
        record_r.job_tag <= run_cmd_r.tag;
        record_r.bag <= '0;
        record_r.table_id <= run_cmd_r.table_id;
        record_r.index <= INDEX_W'(fail_pos);
        record_r.row_bag <= 1'b0;
      end
    end
  end

  // Context of the running command
  pf_ctx_t run_ctx;

  always_comb begin
    run_ctx.queue = run_cmd_r.queue;
    run_ctx.tag = run_cmd_r.tag;
    run_ctx.table_id = run_cmd_r.table_id;
    run_ctx.tdesc = run_cmd_r.tdesc;
    run_ctx.cache_ways = run_cmd_r.cache_ways;
  end

  // Conditions shared by both forms of each property
  logic finish_rows;
  logic finish_quiet;
  logic row_ok;
  logic req_rise_ok;
  logic reads_owned;
  logic tags_free;
  logic sectors_ok;
  logic claim_ok;
  logic busy_ok;

  assign finish_rows = run_reported_r == run_taken_r && run_taken_r == run_limit_r
      && (run_dropped_r || run_failed_r || run_limit_r == POS_W'(run_cmd_r.count));
  assign finish_quiet = !agen_busy && outstanding == '0 && mem_valid_r == '0;
  assign row_ok = run_valid_r && !run_dropped_r
      && int'(mshr_free) >= PF_RESERVE + int'(claimed) + int'(take_need)
      && POS_W'(row.pos) == run_taken_r && run_taken_r < run_limit_r
      && (!DATA || row.row == element(run_id_r, run_cmd_r, row.pos)) && !row_read_open;
  assign req_rise_ok = run_valid_r && (!run_failed_r || fail_end_d1_r) && (!run_dropped_r || flush);
  assign busy_ok = busy ? 1'b1 : pend_valid_r == '0 && !run_valid_r && owed_r == OWED_W'(count.rows_dropped);

  always_comb begin
    reads_owned = 1'b1;
    tags_free = 1'b1;
    for (int e = 0; e < READS; e++) begin
      if (mem_valid_r[e]) begin
        reads_owned &= run_valid_r && mem_id_r[e] == run_id_r;
        tags_free &= list_req.tag != mem_tag_r[e];
      end
    end
  end

  // The unit's count of hint sectors lags the harness by its input register
  logic [OUT_W:0] sectors_unit;
  logic [OUT_W:0] sectors_unit_ended;

  assign sectors_unit = (OUT_W + 1)'(u_dut.sectors_r) + (OUT_W + 1)'(u_dut.sectors_added);
  assign sectors_unit_ended = (OUT_W + 1)'(u_dut.sectors_ended);
  assign sectors_ok = sectors_unit >= sectors_unit_ended
      && sectors_unit - sectors_unit_ended == (OUT_W + 1)'(outstanding);

  // The unit's claim also lags: flushed and decided sectors leave it a cycle
  // after they leave the harness's count
  logic [OUT_W:0] claim_lag;

  always_comb begin
    claim_lag = (OUT_W + 1)'(acct_d1_r.sectors_flushed);
    for (int b = 0; b < CACHE_BANKS; b++) begin
      claim_lag += (OUT_W + 1)'(outcome_valid_d1_r[b]);
    end
  end

  assign claim_ok = (OUT_W + 1)'(u_dut.claim_r) == claimed + claim_lag;

`ifdef FORMAL
  // Reset in the first cycle
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  always_comb begin
    if (first_r) begin
      m_reset_first : assume (!i_rst_n);
    end
    m_count_size : assume (i_cmd.count <= PF_COUNT_W'(COUNT_MAX));
    // nh_qmgr hands off only a list aligned to its element size
    m_list_aligned : assume (!i_cmd_valid || i_cmd.list_addr[1:0] == '0 && (!i_cmd.idx64 || !i_cmd.list_addr[2]));
    m_mshr_free : assume (i_mshr_free <= (MSHR_W + 1)'(NUM_MSHRS));
    m_tdesc : assume (!i_cmd_valid || tdesc_ok(i_cmd.tdesc));
  end

  always_comb begin
    if (i_rst_n) begin
      // Commands
      if (dut_start) begin
        a_start_oldest : assert ((dut_start_pick & (dut_start_pick - 1'b1)) == '0
            && (oldest & dut_start_pick) != '0 && !run_valid_r);
      end
      if (dut_finish) begin
        a_finish_running : assert (run_valid_r);
        a_finish_rows : assert (finish_rows);
        a_finish_quiet : assert (finish_quiet);
      end
      a_running : assert (running == run_valid_r);
      if (run_valid_r) begin
        a_ctx : assert (ctx == run_ctx);
      end
      a_busy : assert (busy_ok);

      // Drops and rows
      a_flush : assert (flush == flush_due_r);
      a_owed : assert (!owed_nxt[OWED_W-1]);
      if (row_valid) begin
        a_row : assert (row_ok);
      end

      // Hint sectors
      a_sectors : assert (sectors_ok);
      a_claim : assert (claim_ok);
      a_counts : assert (count.rows == count_d2_r.rows && count.skipped == count_d2_r.skipped
          && count.present == count_d2_r.present && count.fetched == count_d2_r.fetched
          && count.dropped == count_d2_r.dropped);

      // List reads
      if (list_req_valid) begin
        a_list_shape : assert (list_req.addr[4:0] == '0 && list_req.len <= 8'd15
            && {1'b0, list_req.addr[11:5]} + {1'b0, list_req.len[6:0]} <= 8'd127 && tags_free);
        if (!req_held_r) begin
          a_list_running : assert (req_rise_ok);
        end
      end
      a_read_owner : assert (reads_owned);

      // Records
      if (err_valid) begin
        a_record : assert (record_owed_r && err_event == record_r);
      end
    end
  end

  // Unit state against the shadow, for k-induction
  if (HELPERS) begin : g_helpers
    // Rows the unit still owes to PF_ROWS_DROPPED
    logic [OWED_W-1:0] unit_owed;
    logic [ POS_W-1:0] unit_limit;
    logic [ POS_W-1:0] fifo_count;
    logic [       1:0] fifo_head;

    assign unit_owed = OWED_W'(u_dut.count_r.rows_dropped) + OWED_W'(u_dut.drop_rows)
        + (OWED_W'(u_dut.owed_units_r) << PF_COUNT_W);
    assign unit_limit = u_dut.cut_r ? POS_W'(u_dut.taken_r)
        : POS_W'(u_dut.fail_apply_r ? u_dut.fail_pos_r : u_dut.limit_r);
    assign fifo_count = POS_W'(u_dut.u_list.u_rows.count_r);
    assign fifo_head = 2'(u_dut.u_list.u_rows.read_ptr_r);

    // Units of 65,536 dropped rows still to be counted, against the commands
    // that can still add to them. Each sum of n counts carries at most n - 1
    // units, and one unit leaves a cycle, so this bound holds.
    logic [7:0] owed_items;

    always_comb begin
      owed_items = 8'(u_dut.owed_units_r) + 8'(u_dut.replaced_count_r != '0)
          + 8'(u_dut.in_count_r != '0) + 8'(u_dut.run_valid_r);
      for (int q = 0; q < NUM_QUEUES; q++) begin
        owed_items += 8'(u_dut.pend_valid_r[q]) + 8'(u_dut.drop_mask_r[q]);
      end
    end

    // Descriptors of pending commands, and the rows nh_agen holds
    logic pend_tdesc_ok;
    logic agen_rows_ok;

    always_comb begin
      pend_tdesc_ok = 1'b1;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        pend_tdesc_ok &= !pend_valid_r[q] || tdesc_ok(pend_cmd_r[q].tdesc);
      end
      agen_rows_ok = 1'b1;
      for (int e = 0; e < AGEN_ROWS; e++) begin
        if (3'(e) < agen_rows_r) begin
          agen_rows_ok &= agen_need_r[e] <= AGEN_W'(33) && (agen_skip_r[e] ? agen_need_r[e] == '0
              : agen_need_r[e] != '0);
        end
      end
    end

    // Rows in the FIFO and outcomes in the input register, as flags
    logic fifo_ok;
    logic outcomes_ok;

    always_comb begin
      fifo_ok = 1'b1;
      for (int i = 0; i < 2; i++) begin
        if (POS_W'(i) < fifo_count) begin
          fifo_ok &= POS_W'(u_dut.u_list.u_rows.mem_r[1'(fifo_head + 2'(i))][PF_COUNT_W-1:0])
              == run_taken_r + POS_W'(i);
        end
      end
      outcomes_ok = 1'b1;
      for (int b = 0; b < CACHE_BANKS; b++) begin
        if (outcome_valid_d1_r[b]) begin
          outcomes_ok &= u_dut.outcome_r[b] == outcome_d1_r[b];
        end
      end
    end

    // Read slots of the list stream, in ring order from the head: each read
    // starts where the one before it ended, in the ring of beats and in list
    // positions, and the next row to stage lies in the head read
    logic        ring_shape_ok;
    logic        ring_pos_ok;
    logic        ring_room_ok;
    logic        stage_ok;
    logic        req_ok;
    logic [ 1:0] ring_slot;
    logic [ 1:0] next_slot;
    logic [ 3:0] lanes;
    logic [ 4:0] beats_total;
    logic [ 2:0] head_beats_used;
    logic [19:0] pos_after;
    logic [ 2:0] first_lane;
    logic [POS_W-1:0] req_pos_expected;
    logic [     19:0] list_end_pos;
    logic [POS_W-1:0] fail_limit;
    logic             slot_found;

    assign lanes = u_dut.u_list.idx64_r ? 4'd4 : 4'd8;
    assign first_lane = u_dut.u_list.first_lane_r;

    always_comb begin
      ring_shape_ok = int'(u_dut.u_list.slot_count_r) <= READS
          && u_dut.u_list.slot_tail_r == 2'(u_dut.u_list.slot_head_r + 2'(u_dut.u_list.slot_count_r))
          && (!u_dut.u_list.req_first_r || u_dut.u_list.slot_count_r == '0 && !u_dut.u_list.req_valid_r
          && !u_dut.u_list.failed_r);
      ring_pos_ok = 1'b1;
      ring_room_ok = int'(u_dut.u_list.used_r) <= nh_pf_pkg::PF_RING_BEATS;
      beats_total = '0;
      pos_after = '0;
      for (int k = 0; k < READS; k++) begin
        ring_slot = 2'(u_dut.u_list.slot_head_r + 2'(k));
        next_slot = 2'(ring_slot + 2'd1);
        ring_shape_ok &= u_dut.u_list.slot_busy_r[ring_slot] == (3'(k) < 3'(u_dut.u_list.slot_count_r));
        if (3'(k) < 3'(u_dut.u_list.slot_count_r)) begin
          beats_total += 5'(u_dut.u_list.slot_beats_r[ring_slot]);
          ring_room_ok &= u_dut.u_list.slot_pos_r[ring_slot] < run_cmd_r.count;
          // Sum in 20 bits, because the last read of a list of 65,535 rows
          // can end past position 65,535
          pos_after = 20'(u_dut.u_list.slot_pos_r[ring_slot])
              + 20'(u_dut.u_list.slot_beats_r[ring_slot]) * 20'(lanes)
              - (u_dut.u_list.slot_pos_r[ring_slot] == '0 ? 20'(first_lane) : 20'd0);
          ring_shape_ok &= pos_after < 20'(run_cmd_r.count) + 20'(lanes)
              && u_dut.u_list.slot_beats_r[ring_slot] != '0
              && int'(u_dut.u_list.slot_beats_r[ring_slot]) <= nh_pf_pkg::PF_BURST_BEATS
              && u_dut.u_list.slot_landed_r[ring_slot] <= u_dut.u_list.slot_beats_r[ring_slot]
              && (u_dut.u_list.slot_ended_r[ring_slot] || u_dut.u_list.slot_landed_r[ring_slot]
              < u_dut.u_list.slot_beats_r[ring_slot])
              && (!u_dut.u_list.slot_ended_r[ring_slot] || u_dut.u_list.slot_failed_r[ring_slot]
              || u_dut.u_list.slot_landed_r[ring_slot] == u_dut.u_list.slot_beats_r[ring_slot])
              && u_dut.u_list.slot_end_r[ring_slot] == 3'(u_dut.u_list.slot_start_r[ring_slot]
              + 3'(u_dut.u_list.slot_beats_r[ring_slot]) - 3'd1);
          if (3'(k + 1) < 3'(u_dut.u_list.slot_count_r)) begin
            ring_shape_ok &= u_dut.u_list.slot_start_r[next_slot]
                == 3'(u_dut.u_list.slot_end_r[ring_slot] + 3'd1);
            ring_pos_ok &= 20'(u_dut.u_list.slot_pos_r[next_slot]) == pos_after;
          end else begin
            ring_shape_ok &= u_dut.u_list.write_ptr_r == 3'(u_dut.u_list.slot_end_r[ring_slot] + 3'd1);
            ring_pos_ok &= 20'(u_dut.u_list.req_pos_r) == pos_after;
          end
        end
      end

      head_beats_used = 3'(u_dut.u_list.head_ptr_r - u_dut.u_list.slot_start_r[u_dut.u_list.slot_head_r]);
      if (u_dut.u_list.slot_count_r != '0) begin
        ring_shape_ok &= head_beats_used < u_dut.u_list.slot_beats_r[u_dut.u_list.slot_head_r]
            && 5'(u_dut.u_list.used_r) == beats_total - 5'(head_beats_used);
        stage_ok = 20'(u_dut.u_list.stage_pos_r) == 20'(u_dut.u_list.slot_pos_r[u_dut.u_list.slot_head_r])
            + 20'(head_beats_used) * 20'(lanes) + 20'(u_dut.u_list.lane_r)
            - (u_dut.u_list.slot_pos_r[u_dut.u_list.slot_head_r] == '0 ? 20'(first_lane) : 20'd0);
      end else begin
        ring_shape_ok &= u_dut.u_list.used_r == '0 && u_dut.u_list.head_ptr_r == u_dut.u_list.write_ptr_r;
        stage_ok = u_dut.u_list.req_first_r
            ? u_dut.u_list.lane_r == first_lane && u_dut.u_list.stage_pos_r == '0
            && u_dut.u_list.req_pos_r == '0
            : u_dut.u_list.lane_r == '0 && (POS_W'(u_dut.u_list.stage_pos_r) == u_dut.u_list.req_pos_r
            || u_dut.u_list.stage_left_r == '0);
      end
      stage_ok &= u_dut.u_list.lane_r <= (u_dut.u_list.idx64_r ? 3'd3 : 3'd7)
          && first_lane == (u_dut.u_list.idx64_r ? 3'(run_cmd_r.list_addr[4:3]) : run_cmd_r.list_addr[4:2]);

      // Every open slot has its read in the memory or presented
      for (int k = 0; k < READS; k++) begin
        if (u_dut.u_list.slot_busy_r[k] && !u_dut.u_list.slot_ended_r[k]) begin
          slot_found = u_dut.u_list.req_valid_r && u_dut.u_list.req_r.tag[READ_W-1:0] == 2'(k);
          for (int e = 0; e < READS; e++) begin
            slot_found |= mem_valid_r[e] && mem_tag_r[e][READ_W-1:0] == 2'(k);
          end
          ring_shape_ok &= slot_found;
        end
      end

      // Without a drop, the limit is the first position of the earliest read
      // that has ended failed, or COUNT
      fail_limit = POS_W'(run_cmd_r.count);
      for (int k = 0; k < READS; k++) begin
        if (u_dut.u_list.slot_busy_r[k] && u_dut.u_list.slot_ended_r[k] && u_dut.u_list.slot_failed_r[k]
            && POS_W'(u_dut.u_list.slot_pos_r[k]) < fail_limit) begin
          fail_limit = POS_W'(u_dut.u_list.slot_pos_r[k]);
        end
      end
      stage_ok &= run_dropped_r || run_limit_r == fail_limit;

      // The reads still to come end in the beat of the last element
      list_end_pos = 20'(u_dut.u_list.req_pos_r) + 20'(u_dut.u_list.req_left_r) * 20'(lanes)
          - (u_dut.u_list.req_first_r ? 20'(first_lane) : 20'd0);
      req_ok = run_cmd_r.count == '0 ? u_dut.u_list.req_left_r == '0
          : list_end_pos >= 20'(run_cmd_r.count) && list_end_pos < 20'(run_cmd_r.count) + 20'(lanes);

      // The next read starts at the next position of the list
      req_pos_expected = first_pos(run_cmd_r, {u_dut.u_list.req_addr_r, 5'd0});
      req_ok &= u_dut.u_list.req_first_r
          ? u_dut.u_list.req_addr_r == run_cmd_r.list_addr[ADDR_W-1:5] && u_dut.u_list.req_pos_r == '0
          : u_dut.u_list.req_pos_r == req_pos_expected && {u_dut.u_list.req_addr_r, 5'd0} - run_cmd_r.list_addr
          < ADDR_W'(1 << 20) || u_dut.u_list.req_left_r == '0;
    end

    // Pending commands and their order
    for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue
      always_comb begin
        if (i_rst_n && pend_valid_r[q]) begin
          h_pending_cmd : assert (u_dut.pend_cmd_r[q] == pend_cmd_r[q] && !u_dut.drop_mask_r[q]
              && pend_cmd_r[q].list_addr[1:0] == '0 && (!pend_cmd_r[q].idx64 || !pend_cmd_r[q].list_addr[2])
              && pend_cmd_r[q].count <= PF_COUNT_W'(COUNT_MAX));
        end
      end

      for (genvar r = 0; r < NUM_QUEUES; r++) begin : g_other
        if (r != q) begin : g_pair
          always_comb begin
            if (i_rst_n && pend_valid_r[q] && pend_valid_r[r]) begin
              h_order : assert (u_dut.older_r[q][r] == older_r[q][r] && older_r[q][r] != older_r[r][q]);
            end
          end
        end
      end
    end

    // Every read the memory holds has an open slot of the running command
    for (genvar e = 0; e < READS; e++) begin : g_read
      logic [READ_W-1:0] slot;
      logic              tags_apart;

      assign slot = mem_tag_r[e][READ_W-1:0];

      always_comb begin
        tags_apart = 1'b1;
        for (int f = 0; f < READS; f++) begin
          if (f != e && mem_valid_r[f]) begin
            tags_apart &= mem_tag_r[e] != mem_tag_r[f];
          end
        end
      end

      always_comb begin
        if (i_rst_n && mem_valid_r[e]) begin
          h_read_slot : assert (tags_apart
              && mem_tag_r[e][CTRL_TAG_W-1:READ_W] == {(CTRL_TAG_W - READ_W - 1)'(0), u_dut.u_list.gen_r}
              && u_dut.u_list.slot_busy_r[slot] && !u_dut.u_list.slot_ended_r[slot]
              && u_dut.u_list.slot_failed_r[slot] == (mem_err_r[e] != RD_OK)
              && (mem_err_r[e] == RD_OK || u_dut.u_list.slot_reason_r[slot]
              == (mem_err_r[e] == RD_TIMEOUT ? ERR_CSR_TIMEOUT : ERR_CSR_READ))
              && POS_W'(u_dut.u_list.slot_pos_r[slot]) == first_pos(run_cmd_r, mem_first_r[e])
              && first_pos(run_cmd_r, mem_first_r[e]) >= POS_W'(u_dut.u_list.stage_pos_r)
              && 5'(u_dut.u_list.slot_landed_r[slot]) + mem_left_r[e] == 5'(u_dut.u_list.slot_beats_r[slot])
              && mem_left_r[e] != '0 && int'(u_dut.u_list.slot_beats_r[slot]) <= nh_pf_pkg::PF_BURST_BEATS
              && mem_first_r[e][4:0] == '0
              && mem_end_r[e] - mem_first_r[e] == ADDR_W'(u_dut.u_list.slot_beats_r[slot]) << 5
              && mem_end_r[e] - mem_addr_r[e] == ADDR_W'(mem_left_r[e]) << 5
              && 8'(mem_first_r[e][11:5]) + 8'(u_dut.u_list.slot_beats_r[slot]) <= 8'd128
              && (run_cmd_r.list_addr - mem_first_r[e] < ADDR_W'(32)
              || mem_first_r[e] - run_cmd_r.list_addr < ADDR_W'(1 << 20)));
        end
      end
    end

    always_comb begin
      if (i_rst_n) begin
        // Pending table and hand-off order
        h_pending : assert (u_dut.pend_valid_r == pend_valid_r);
        h_pending_tdesc : assert (pend_tdesc_ok);

        // Rows nh_agen holds
        h_agen_rows : assert (agen_rows_ok);

        // Running command
        h_run : assert (u_dut.run_valid_r == run_valid_r && u_dut.flush_r == flush_due_r
            && u_dut.cut_r == (flush_due_r || start_drop_d1_r));
        if (run_valid_r) begin
          h_run_state : assert (u_dut.dropped_r == run_dropped_r && u_dut.run_ctx_r == run_ctx
              && u_dut.run_count_r == run_cmd_r.count && u_dut.u_list.active_r
              && u_dut.u_list.idx64_r == run_cmd_r.idx64 && run_cmd_r.list_addr[1:0] == '0
              && (!run_cmd_r.idx64 || !run_cmd_r.list_addr[2]) && run_cmd_r.count <= PF_COUNT_W'(COUNT_MAX)
              && tdesc_ok(run_cmd_r.tdesc));
          h_run_rows : assert (POS_W'(u_dut.taken_r) == run_taken_r
              && POS_W'(u_dut.reported_r) + POS_W'(u_dut.acct_r.looked_up || u_dut.acct_r.skipped)
              == run_reported_r && run_reported_r + POS_W'(agen_rows_r) == run_taken_r
              && run_taken_r <= run_limit_r && run_limit_r <= POS_W'(run_cmd_r.count)
              && (run_limit_r == POS_W'(run_cmd_r.count) || run_dropped_r || run_failed_r)
              && (!run_dropped_r || run_limit_r == run_taken_r)
              && POS_W'(u_dut.u_list.stage_pos_r) >= run_taken_r
              && unit_limit == run_limit_r && u_dut.left_r == u_dut.limit_r - u_dut.taken_r
              && (!u_dut.fail_apply_r || u_dut.fail_cut_r == u_dut.limit_r - u_dut.fail_pos_r));
          h_run_fail : assert (u_dut.u_list.failed_r == run_failed_r
              && u_dut.fail_valid_r == fail_end_d1_r
              && (!fail_end_d1_r || POS_W'(u_dut.fail_pos_r) == fail_pos_d1_r)
              && u_dut.record_done_r == (run_failed_r && !record_due_r)
              && (!u_dut.fail_apply_r || fail_end_d1_r));
          // Rows staged and waiting in the row FIFO are the next ones in order
          h_stage : assert ((run_dropped_r || POS_W'(u_dut.u_list.stage_pos_r) == run_taken_r + fifo_count)
              && POS_W'(u_dut.u_list.stage_pos_r) + POS_W'(u_dut.u_list.stage_left_r)
              == POS_W'(run_cmd_r.count)
              && (run_dropped_r || POS_W'(u_dut.u_list.stage_pos_r) <= run_limit_r));
          h_fifo : assert (run_dropped_r || fifo_ok);
        end else begin
          h_idle : assert (agen_rows_r == '0 && agen_sectors_r == '0 && outstanding == '0
              && mem_valid_r == '0 && !u_dut.u_list.active_r && !u_dut.u_list.req_valid_r
              && u_dut.u_list.slot_busy_r == '0 && u_dut.u_list.u_rows.count_r == '0
              && !u_dut.fail_apply_r && !u_dut.fail_valid_r);
        end

        // Read slots of the list stream
        if (run_valid_r) begin
          h_ring_shape : assert (ring_shape_ok);
          h_ring_pos : assert (ring_pos_ok);
          h_ring_room : assert (ring_room_ok);
          h_stage_end : assert (u_dut.u_list.stage_left_r != '0 || u_dut.u_list.req_left_r == '0
              && u_dut.u_list.slot_count_r == '0 && !u_dut.u_list.req_valid_r);
          h_ring_stage : assert (stage_ok);
          h_ring_req : assert (req_ok);
        end

        // Row FIFO of the list stream
        h_fifo_state : assert (fifo_count <= POS_W'(2)
            && u_dut.u_list.u_rows.empty_r == (fifo_count == '0)
            && u_dut.u_list.u_rows.full_r == (fifo_count == POS_W'(2))
            && 1'(u_dut.u_list.u_rows.write_ptr_r) == 1'(fifo_head + 2'(fifo_count)));

        // The harness's own environment stays within its counters
        h_env : assert (agen_rows_r <= 3'(AGEN_ROWS) && agen_sectors_r <= AGEN_W'(AGEN_CAP + 33)
            && (OUT_W + 1)'(bank_sectors_r) + (OUT_W + 1)'(mshr_sectors_r) <= (OUT_W + 1)'(OUT_CAP + 1));

        // Rows owed, registered inputs and counter increments
        h_owed : assert (owed_r == unit_owed && owed_items <= 8'd12
            && (u_dut.pend_valid_r & u_dut.drop_mask_r) == '0);
        h_inputs : assert (u_dut.acct_r == acct_d1_r && u_dut.outcome_valid_r == outcome_valid_d1_r
            && u_dut.hint_end_r == hint_end_d1_r && u_dut.agen_busy_r == agen_busy_d1_r);
        h_outcome : assert (outcomes_ok);
        h_report_one : assert (!(acct_d1_r.looked_up && acct_d1_r.skipped));
        h_count_next : assert (count_d1_r.rows == u_dut.acct_r.looked_up
            && count_d1_r.skipped == u_dut.acct_r.skipped
            && count_d1_r.present == 2'(u_dut.present_count) && count_d1_r.fetched == 2'(u_dut.fetched_count)
            && count_d1_r.dropped == (ROW_SECTORS_W + 1)'(u_dut.acct_r.sectors_flushed)
            + (ROW_SECTORS_W + 1)'(u_dut.bank_dropped_count));

        // Registers of the cycle after a drop, a start or a failed read
        h_flush_drop : assert (!flush_due_r || run_valid_r && run_dropped_r);
        h_start_drop : assert (!start_drop_d1_r || run_valid_r && run_dropped_r && run_taken_r == '0
            && !run_failed_r && !fail_end_d1_r);
        h_fail_end : assert (!fail_end_d1_r || run_valid_r && run_failed_r);

        // Record
        h_record : assert ((!record_owed_r || run_valid_r && run_failed_r)
            && u_dut.err_valid_r == (record_owed_r && !record_due_r)
            && (!record_owed_r || record_due_r || u_dut.err_r == record_r)
            && (!record_due_r || (u_dut.fail_reason_r == record_r.reason
            && INDEX_W'(u_dut.fail_pos_r) == record_r.index)));
        h_record_due : assert (!record_due_r || record_owed_r && fail_end_d1_r);
        h_record_ctx : assert (!record_owed_r || record_r.queue == run_cmd_r.queue
            && record_r.job_tag == run_cmd_r.tag && record_r.table_id == run_cmd_r.table_id
            && record_r.bag == '0);

        if (u_dut.u_list.req_valid_r) begin
          h_req_next : assert (u_dut.u_list.slot_count_r != '0
              && u_dut.u_list.req_r.tag[READ_W-1:0] == 2'(u_dut.u_list.slot_tail_r - 2'd1)
              && u_dut.u_list.req_addr_r == u_dut.u_list.req_r.addr[ADDR_W-1:5] + 43'(u_dut.u_list.req_r.len)
              + 43'd1);
          h_req_slot : assert (run_valid_r && u_dut.u_list.req_r.tag[CTRL_TAG_W-1:READ_W]
              == {(CTRL_TAG_W - READ_W - 1)'(0), u_dut.u_list.gen_r}
              && u_dut.u_list.slot_busy_r[u_dut.u_list.req_r.tag[READ_W-1:0]]
              && !u_dut.u_list.slot_ended_r[u_dut.u_list.req_r.tag[READ_W-1:0]]
              && !u_dut.u_list.slot_failed_r[u_dut.u_list.req_r.tag[READ_W-1:0]]
              && u_dut.u_list.slot_landed_r[u_dut.u_list.req_r.tag[READ_W-1:0]] == '0
              && 8'(u_dut.u_list.slot_beats_r[u_dut.u_list.req_r.tag[READ_W-1:0]]) == u_dut.u_list.req_r.len + 8'd1
              && int'(u_dut.u_list.req_r.len) < nh_pf_pkg::PF_BURST_BEATS && u_dut.u_list.req_r.addr[4:0] == '0
              && 8'(u_dut.u_list.req_r.addr[11:5]) + u_dut.u_list.req_r.len < 8'd128
              && (run_cmd_r.list_addr - u_dut.u_list.req_r.addr < ADDR_W'(32)
              || u_dut.u_list.req_r.addr - run_cmd_r.list_addr < ADDR_W'(1 << 20))
              && POS_W'(u_dut.u_list.slot_pos_r[u_dut.u_list.req_r.tag[READ_W-1:0]])
              == first_pos(run_cmd_r, u_dut.u_list.req_r.addr)
              && first_pos(run_cmd_r, u_dut.u_list.req_r.addr) >= POS_W'(u_dut.u_list.stage_pos_r)
              && (req_held_r || !run_dropped_r || flush) && (req_held_r || !run_failed_r || fail_end_d1_r));
        end
      end
    end
  end
`else
  m_list_aligned :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cmd_valid |-> i_cmd.list_addr[1:0] == '0 && (!i_cmd.idx64 || !i_cmd.list_addr[2]))
  else $error("nh_fv_pf: list address %h not aligned to its elements", $sampled(i_cmd.list_addr));

  m_tdesc :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) i_cmd_valid |-> tdesc_ok(i_cmd.tdesc))
  else $error("nh_fv_pf: descriptor with format %0d and D %0d handed off", $sampled(i_cmd.tdesc.fmt),
              $sampled(i_cmd.tdesc.dim));

  a_start_oldest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dut_start |-> $onehot(dut_start_pick) && (oldest & dut_start_pick) != '0 && !run_valid_r)
  else $error("nh_fv_pf: queue %0d started out of hand-off order", $sampled(start_queue));

  a_finish_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dut_finish |-> run_valid_r)
  else $error("nh_fv_pf: finish with no running command");

  a_finish_rows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dut_finish |-> finish_rows)
  else
    $error(
        "nh_fv_pf: finished with %0d rows taken, %0d reported, limit %0d of COUNT %0d",
        $sampled(run_taken_r),
        $sampled(run_reported_r),
        $sampled(run_limit_r),
        $sampled(run_cmd_r.count)
    );

  a_finish_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dut_finish |-> finish_quiet)
  else
    $error(
        "nh_fv_pf: finished with nh_agen busy, %0d sectors or list reads %b outstanding",
        $sampled(outstanding),
        $sampled(mem_valid_r)
    );

  a_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) running == run_valid_r)
  else $error("nh_fv_pf: o_running %b, shadow %b", $sampled(running), $sampled(run_valid_r));

  a_ctx :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) run_valid_r |-> ctx == run_ctx)
  else $error("nh_fv_pf: context not that of the running command");

  a_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) busy_ok)
  else $error("nh_fv_pf: o_busy %b with %0d rows owed", $sampled(busy), $sampled(owed_r));

  a_flush :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) flush == flush_due_r)
  else $error("nh_fv_pf: flush %b, but a drop of the running command %s in the cycle before",
              $sampled(flush), $sampled(flush_due_r) ? "came" : "did not come");

  a_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !owed_nxt[OWED_W-1])
  else $error("nh_fv_pf: more rows counted as dropped than were dropped");

  a_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) row_valid |-> row_ok)
  else
    $error(
        "nh_fv_pf: row %h at position %0d, expected %h at %0d below %0d, %0d MSHRs free for %0d sectors",
        $sampled(row.row),
        $sampled(row.pos),
        $sampled(element(run_id_r, run_cmd_r, row.pos)),
        $sampled(run_taken_r),
        $sampled(run_limit_r),
        $sampled(mshr_free),
        $sampled(claimed) + $sampled(take_need)
    );

  a_sectors :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sectors_ok)
  else $error("nh_fv_pf: unit counts hint sectors wrongly, %0d outstanding", $sampled(outstanding));

  a_claim :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) claim_ok)
  else $error("nh_fv_pf: unit claims %0d hint sectors, expected %0d", $sampled(u_dut.claim_r), $sampled(
      claimed + claim_lag));

  a_counts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      count.rows == count_d2_r.rows && count.skipped == count_d2_r.skipped
      && count.present == count_d2_r.present && count.fetched == count_d2_r.fetched
      && count.dropped == count_d2_r.dropped)
  else $error("nh_fv_pf: counter increments differ from the reports");

  a_list_shape :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      list_req_valid |-> list_req.addr[4:0] == '0 && list_req.len <= 8'd15
      && {1'b0, list_req.addr[11:5]} + {1'b0, list_req.len[6:0]} <= 8'd127 && tags_free)
  else $error("nh_fv_pf: list read %h of %0d beats misshapen or with a busy tag", $sampled(
      list_req.addr), $sampled(list_req.len) + 1);

  a_list_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      list_req_valid && !req_held_r |-> req_rise_ok)
  else $error("nh_fv_pf: list read started with no live running command");

  a_read_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) reads_owned)
  else $error("nh_fv_pf: list read of another command outstanding");

  a_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      err_valid |-> record_owed_r && err_event == record_r)
  else $error("nh_fv_pf: record %p, expected %p (owed %b)", $sampled(err_event), $sampled(
      record_r), $sampled(record_owed_r));
`endif

endmodule
