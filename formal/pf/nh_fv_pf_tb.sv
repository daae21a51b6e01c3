// Random commands, drops and answers for the nh_pf harness, with the cover
// points of the prefetch plan
module nh_fv_pf_tb;
  import nh_pkg::*;

  localparam int CYCLES = 200000;
  localparam int RESET_CYCLES = 16;
  localparam int READ_W = 2;
  localparam int TABLES_USED = 4;
  // The phase in which the bench plays the MSHRs and banks as nh_mshr and
  // nh_cache do, on slow memory with no demand traffic
  localparam int PHASE_SLOW = 4;
  localparam int SLOW_LATENCY = 400;
  localparam int LOOKUP_CYCLES = 5;

  logic                           clk = 1'b1;
  logic                           rst_n = 1'b0;
  int                             cycle = 0;
  int                             reset_left = RESET_CYCLES;
  logic                           cmd_valid;
  pf_cmd_t                        cmd;
  logic    [ NUM_QUEUES-1:0]      drop_queue;
  logic    [ NUM_QUEUES-1:0]      ways_write;
  logic                           commit_valid;
  logic    [    TABLE_W-1:0]      commit_table;
  logic                           req_ready;
  logic                           rsp_valid;
  logic    [     READ_W-1:0]      rsp_pick;
  rd_err_e                        rsp_err;
  logic                           row_ready;
  logic                           report;
  logic    [            1:0]      sectors_sent;
  logic    [            2:0]      sectors_flushed;
  logic    [CACHE_BANKS-1:0]      outcome_valid;
  logic    [CACHE_BANKS-1:0][1:0] outcome_kind;
  logic    [       MSHR_W:0]      mshr_free;
  logic    [   PF_END_W-1:0]      hint_end;
  logic                           err_ready;

  // Which of the two queue requests of nh_qmgr a drop pulse stands for
  logic                           drop_is_abort;

  always #1 clk = !clk;

  nh_fv_pf u_fv (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_cmd_valid      (cmd_valid),
      .i_cmd            (cmd),
      .i_drop_queue     (drop_queue),
      .i_ways_write     (ways_write),
      .i_commit_valid   (commit_valid),
      .i_commit_table   (commit_table),
      .i_req_ready      (req_ready),
      .i_rsp_valid      (rsp_valid),
      .i_rsp_pick       (rsp_pick),
      .i_rsp_err        (rsp_err),
      .i_row_ready      (row_ready),
      .i_report         (report),
      .i_sectors_sent   (sectors_sent),
      .i_sectors_flushed(sectors_flushed),
      .i_outcome_valid  (outcome_valid),
      .i_outcome_kind   (outcome_kind),
      .i_mshr_free      (mshr_free),
      .i_hint_end       (hint_end),
      .i_err_ready      (err_ready)
  );

  // Inputs change on the falling edge, so a reset pulse is seen alike by the
  // design and by each assertion's disable condition
  always @(negedge clk) begin
    cycle <= cycle + 1;
    if (reset_left != 0) begin
      reset_left <= reset_left - 1;
      rst_n <= 1'b0;
    end else if ($urandom_range(0, 19999) == 0) begin
      reset_left <= RESET_CYCLES - 1;
      rst_n <= 1'b0;
    end else begin
      rst_n <= 1'b1;
    end
  end

  // Phases of a few thousand cycles with a different mix, so that long
  // commands finish in some, drops pile up in others, list reads fail often
  // in one and the MSHRs are played faithfully in another
  int phase;

  always @(negedge clk) begin
    if (cycle % 4096 == 0) begin
      phase <= $urandom_range(0, PHASE_SLOW);
    end
  end

  // Commands: short lists mostly, of both element sizes, at any place in a
  // page, on a few tables so that commits meet them
  always @(negedge clk) begin
    pf_cmd_t next;
    int      rate;
    rate = phase == 0 ? 400 : 60;
    next = '0;
    next.queue = QUEUE_W'($urandom);
    next.tag = JOB_TAG_W'($urandom);
    next.table_id = TABLE_W'($urandom_range(0, TABLES_USED - 1));
    next.tdesc.base = {$urandom, $urandom};
    next.tdesc.last_row = $urandom;
    next.tdesc.stride = STRIDE_W'($urandom);
    next.tdesc.dim = DIM_W'($urandom_range(4, 512));
    next.tdesc.fmt = row_fmt_e'($urandom_range(0, 6));
    next.idx64 = $urandom_range(0, 1);
    next.list_addr = {16'($urandom), $urandom};
    if ($urandom_range(0, 3) == 0) begin
      next.list_addr[11:0] = 12'hfff - 12'($urandom_range(0, 95));
    end
    next.list_addr[2:0] = '0;
    if (!next.idx64) begin
      next.list_addr[2] = 1'($urandom);
    end
    unique case ($urandom_range(
        0, 9
    ))
      0: next.count = '0;
      1, 2, 3: next.count = PF_COUNT_W'($urandom_range(1, 8));
      4, 5, 6, 7: next.count = PF_COUNT_W'($urandom_range(9, 80));
      default: next.count = PF_COUNT_W'($urandom_range(81, 400));
    endcase
    next.cache_ways = CACHE_WAYS'($urandom);
    next.dropped = $urandom_range(0, 24) == 0;
    cmd_valid <= $urandom_range(0, rate - 1) == 0;
    cmd <= next;
  end

  // Drops from nh_qmgr and nh_regs
  always @(negedge clk) begin
    int rate;
    rate = phase == 1 ? 80 : 900;
    drop_queue <= '0;
    ways_write <= '0;
    if ($urandom_range(0, rate - 1) == 0) begin
      drop_queue[$urandom_range(0, NUM_QUEUES-1)] <= 1'b1;
    end
    drop_is_abort <= $urandom_range(0, 1);
    if ($urandom_range(0, rate - 1) == 0) begin
      ways_write[$urandom_range(0, NUM_QUEUES-1)] <= 1'b1;
    end
    commit_valid <= $urandom_range(0, rate - 1) == 0;
    commit_table <= TABLE_W'($urandom_range(0, TABLES_USED - 1));
  end

  // Control memory: failed beats are rare, so most lists are read whole
  always @(negedge clk) begin
    int pick;
    req_ready <= $urandom_range(0, 3) != 0;
    rsp_valid <= $urandom_range(0, 2) != 0;
    rsp_pick  <= READ_W'($urandom);
    // In one phase failures are common, so that several reads of one
    // command fail
    pick = $urandom_range(0, phase == 3 ? 99 : 999);
    if (pick < 2) begin
      rsp_err <= RD_SLVERR;
    end else if (pick < 4) begin
      rsp_err <= RD_DECERR;
    end else if (pick < 6) begin
      rsp_err <= RD_TIMEOUT;
    end else begin
      rsp_err <= RD_OK;
    end
  end

  // Sectors sent and not yet decided, oldest first, with the cycle of their
  // sending and whether the slow phase checks them, and the cycles at which
  // fetched sectors end. Outcomes and ends of the other phases take the
  // oldest entries, so each queue is as long as the harness's count.
  int bank_sent_at[$];
  bit bank_checked[$];
  int mshr_end_at[$];
  int slow_old_sectors;
  bit slow_last;
  int slow_free_hist[2];
  int slow_fetched_hist[2];
  int slow_end_last;
  int slow_fetched = 0;

  always @(posedge clk) begin
    int sent;
    int flushed;
    int fetched;
    int old;
    slow_last <= phase == PHASE_SLOW;
    if (!rst_n) begin
      bank_sent_at.delete();
      bank_checked.delete();
      mshr_end_at.delete();
      slow_old_sectors <= 0;
      slow_fetched_hist <= '{0, 0};
      slow_end_last <= 0;
    end else begin
      fetched = 0;
      for (int b = 0; b < CACHE_BANKS; b++) begin
        if (u_fv.outcome_valid[b]) begin
          if (phase == PHASE_SLOW && bank_checked[0] && u_fv.outcome[b].dropped) begin
            $error(
                "nh_fv_pf_tb: hint sector sent in cycle %0d dropped in cycle %0d with no demand traffic",
                bank_sent_at[0], cycle);
          end
          if (u_fv.outcome[b].fetched) begin
            fetched++;
            mshr_end_at.push_back(cycle + SLOW_LATENCY);
            slow_fetched += int'(phase == PHASE_SLOW && bank_checked[0]);
          end
          void'(bank_sent_at.pop_front());
          void'(bank_checked.pop_front());
        end
      end
      for (int e = 0; e < int'(u_fv.hint_end); e++) begin
        void'(mshr_end_at.pop_front());
      end
      slow_fetched_hist <= '{slow_fetched_hist[1], fetched};
      slow_end_last <= int'(u_fv.hint_end);

      // Sectors with nh_agen when the slow phase starts went out under the
      // earlier phase's free counts, so their drops are not checked. They
      // leave nh_agen first, and in a cycle sent ones leave before flushed
      // ones.
      old = slow_old_sectors;
      if (phase == PHASE_SLOW && !slow_last) begin
        old = int'(u_fv.agen_queued) + int'(u_fv.agen_sectors_r);
      end
      sent = int'(u_fv.acct.sectors_sent);
      flushed = int'(u_fv.acct.sectors_flushed);
      for (int e = 0; e < sent; e++) begin
        bank_sent_at.push_back(cycle);
        bank_checked.push_back(phase == PHASE_SLOW && old <= e);
      end
      slow_old_sectors <= old - sent - flushed < 0 ? 0 : old - sent - flushed;
    end
  end

  // nh_agen, the banks and the MSHRs. In the slow phase every sector misses,
  // reads end SLOW_LATENCY cycles after their outcome, and a bank fetches by
  // the rule of nh_cache: it needs PF_RESERVE + 1 free on the count of two
  // cycles before, less the takes since and a hint of bank 0 beside it.
  // That count shows a take two cycles after it and an end one cycle after,
  // as nh_mshr's does.
  always @(negedge clk) begin
    int free;
    int room;
    row_ready <= $urandom_range(0, 3) != 0;
    report <= $urandom_range(0, 1);
    sectors_sent <= 2'($urandom);
    sectors_flushed <= 3'($urandom);
    err_ready <= $urandom_range(0, 3) != 0;
    free = NUM_MSHRS - int'(u_fv.mshr_sectors_r) - slow_end_last;
    free = free < 0 ? 0 : free;
    slow_free_hist <= '{slow_free_hist[1], free};
    if (phase == PHASE_SLOW) begin
      room = slow_free_hist[0] - slow_fetched_hist[0] - slow_fetched_hist[1];
      outcome_valid <= '0;
      for (int b = 0; b < CACHE_BANKS; b++) begin
        if (bank_sent_at.size() > b && bank_sent_at[b] + LOOKUP_CYCLES <= cycle) begin
          outcome_valid[b] <= 1'b1;
          outcome_kind[b]  <= room - b >= PF_RESERVE + 1 ? 2'd1 : 2'd2;
        end
      end
      mshr_free <= (MSHR_W + 1)'(free);
      hint_end  <= '0;
      for (int e = 0; e < PF_HINT_ENDS; e++) begin
        if (mshr_end_at.size() > e && mshr_end_at[e] <= cycle) begin
          hint_end <= PF_END_W'(e + 1);
        end
      end
    end else begin
      outcome_valid <= CACHE_BANKS'($urandom);
      for (int b = 0; b < CACHE_BANKS; b++) begin
        outcome_kind[b] <= 2'($urandom);
      end
      mshr_free <= phase == 2 && $urandom_range(
          0, 1
      ) == 0 ? (MSHR_W + 1)'($urandom_range(
          0, 70
      )) : (MSHR_W + 1)'($urandom_range(
          64, 256
      ));
      hint_end <= PF_END_W'($urandom_range(0, PF_HINT_ENDS));
    end
  end

  // Cover points: every drop cause of a held command, the records and a
  // running command replaced by a newer one of its queue
  logic    [NUM_QUEUES-1:0] held;
  logic                     run_live;
  logic    [   QUEUE_W-1:0] run_queue;
  logic    [   TABLE_W-1:0] run_table;
  logic                     fail_drop;
  rd_err_e                  fail_err;

  assign held = u_fv.pend_valid_r;
  assign run_live = u_fv.run_valid_r && !u_fv.run_dropped_r;
  assign run_queue = u_fv.run_cmd_r.queue;
  assign run_table = u_fv.run_cmd_r.table_id;
  assign fail_drop = u_fv.read_fail_end && run_live && !u_fv.run_failed_r;
  assign fail_err = u_fv.fail_err;

  cp_pf_drop_abort :
  cover property (@(posedge clk) disable iff (!rst_n)
      drop_is_abort && ((drop_queue & held) != '0 || (run_live && drop_queue[run_queue])));

  cp_pf_drop_reset :
  cover property (@(posedge clk) disable iff (!rst_n)
      !drop_is_abort && ((drop_queue & held) != '0 || (run_live && drop_queue[run_queue])));

  cp_pf_drop_newer :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_valid && held[cmd.queue]);

  cp_pf_drop_ways :
  cover property (@(posedge clk) disable iff (!rst_n)
      (ways_write & held) != '0 || (run_live && ways_write[run_queue]));

  cp_pf_drop_commit :
  cover property (@(posedge clk) disable iff (!rst_n)
      commit_valid && run_live && run_table == commit_table);

  cp_pf_drop_stale :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_valid && cmd.dropped);

  cp_pf_drop_list_slverr :
  cover property (@(posedge clk) disable iff (!rst_n) fail_drop && fail_err == RD_SLVERR);

  cp_pf_drop_list_decerr :
  cover property (@(posedge clk) disable iff (!rst_n) fail_drop && fail_err == RD_DECERR);

  cp_pf_drop_list_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) fail_drop && fail_err == RD_TIMEOUT);

  cp_pf_record_csr_read :
  cover property (@(posedge clk) disable iff (!rst_n)
      u_fv.record_take && u_fv.err_event.reason == ERR_CSR_READ);

  cp_pf_record_csr_timeout :
  cover property (@(posedge clk) disable iff (!rst_n)
      u_fv.record_take && u_fv.err_event.reason == ERR_CSR_TIMEOUT);

  cp_pf_replaced_running :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_valid && run_live && cmd.queue == run_queue
      && u_fv.run_taken_r != '0);

  // Counts the finished line needs
  int finished = 0;
  int finished_whole = 0;
  int rows = 0;
  int records = 0;
  int fail_drops = 0;
  int replaced = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      finished <= finished + int'(u_fv.dut_finish);
      finished_whole <= finished_whole + int'(u_fv.dut_finish && !u_fv.run_dropped_r
          && u_fv.run_cmd_r.count != '0);
      rows <= rows + int'(u_fv.row_take);
      records <= records + int'(u_fv.record_take);
      fail_drops <= fail_drops + int'(fail_drop);
      replaced <= replaced + int'(cmd_valid && run_live && cmd.queue == run_queue);
    end
  end

  final begin
    if (slow_fetched == 0) begin
      $error("nh_fv_pf_tb: the slow phase fetched no sector");
    end
    if (finished_whole == 0 || rows == 0 || records == 0 || fail_drops == 0 || replaced == 0) begin
      $error("nh_fv_pf_tb: %0d finished whole, %0d rows, %0d records, %0d list drops, %0d replaced",
             finished_whole, rows, records, fail_drops, replaced);
    end else begin
      $display(
          "nh_fv_pf_tb: finished %0d cycles, %0d commands ended (%0d whole), %0d rows, %0d records, %0d list drops, %0d replaced, %0d sectors fetched in the slow phase",
          CYCLES, finished, finished_whole, rows, records, fail_drops, replaced, slow_fetched);
    end
  end

  initial begin
    wait (cycle == CYCLES);
    $finish;
  end

endmodule
