// Completion records on the write side of the control master. Job slots queue
// in dispatch order; a record is written once nh_out has reported its job done
// and every earlier record has been issued, and it retires, advancing CPL_TAIL
// and freeing the slot, in the same order once its B response is in. Records
// of invalidate commands use a fifth write slot and retire on their own.
module nh_qmgr_cpl
  import nh_pkg::*;
  import nh_qmgr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // AW, W and B channels
    output logic                   o_m_ctrl_awvalid,
    input  logic                   i_m_ctrl_awready,
    output logic [  CTRL_ID_W-1:0] o_m_ctrl_awid,
    output logic [     ADDR_W-1:0] o_m_ctrl_awaddr,
    output logic [            7:0] o_m_ctrl_awlen,
    output logic [            2:0] o_m_ctrl_awsize,
    output logic [            1:0] o_m_ctrl_awburst,
    output logic                   o_m_ctrl_wvalid,
    input  logic                   i_m_ctrl_wready,
    output logic [CTRL_DATA_W-1:0] o_m_ctrl_wdata,
    output logic [CTRL_STRB_W-1:0] o_m_ctrl_wstrb,
    output logic                   o_m_ctrl_wlast,
    input  logic                   i_m_ctrl_bvalid,
    output logic                   o_m_ctrl_bready,
    input  logic [  CTRL_ID_W-1:0] i_m_ctrl_bid,
    input  logic [            1:0] i_m_ctrl_bresp,

    input logic       [    WDOG_W-1:0] i_wdog_ctrl,
    input queue_cfg_t [NUM_QUEUES-1:0] i_queue_cfg,

    // Dispatched jobs, in order, and their outcome
    input logic                                         i_push_valid,
    input logic        [   JOB_SLOT_W-1:0]              i_push_slot,
    input job_ctx_t    [NUM_JOB_SLOTS-1:0]              i_job_ctx,
    input logic        [NUM_JOB_SLOTS-1:0][        3:0] i_slot_opcode,
    input logic        [NUM_JOB_SLOTS-1:0]              i_slot_reject,
    input err_reason_e [NUM_JOB_SLOTS-1:0]              i_slot_reason,
    input job_end_t    [NUM_JOB_SLOTS-1:0]              i_csr_job_end,
    input logic        [NUM_JOB_SLOTS-1:0][COUNT_W-1:0] i_agen_skipped,
    input fin_job_t    [NUM_JOB_SLOTS-1:0]              i_fin_job,
    input logic                                         i_job_done_valid,
    input job_done_t                                    i_job_done,

    // Invalidate command records
    input  logic                 i_cmd_valid,
    output logic                 o_cmd_ready,
    input  logic [  QUEUE_W-1:0] i_cmd_queue,
    input  logic [          3:0] i_cmd_opcode,
    input  logic [JOB_TAG_W-1:0] i_cmd_tag,

    // Retired records
    output logic                  o_job_retire,
    output logic [JOB_SLOT_W-1:0] o_job_retire_slot,
    output logic                  o_cmd_retire,
    output logic [   QUEUE_W-1:0] o_retire_queue,

    // Per-queue completion state
    input  logic [NUM_QUEUES-1:0]                 i_queue_clear,
    output logic [NUM_QUEUES-1:0][RING_PTR_W-1:0] o_cpl_tail,
    output logic [NUM_QUEUES-1:0]                 o_cpl_event,

    // Failed record writes and dropped responses
    output logic       o_err_valid,
    input  logic       i_err_ready,
    output err_event_t o_err_event,
    output logic       o_late,
    input  logic       i_late_hold
);

  localparam int ORDER_PTR_W = JOB_SLOT_W + 1;

  // Dispatch order of the job slots
  logic        [NUM_JOB_SLOTS-1:0][JOB_SLOT_W-1:0] order_r;
  logic        [  ORDER_PTR_W-1:0]                 head_r;
  logic        [  ORDER_PTR_W-1:0]                 issue_r;
  logic        [  ORDER_PTR_W-1:0]                 tail_r;
  logic        [NUM_JOB_SLOTS-1:0]                 done_r;
  err_reason_e [NUM_JOB_SLOTS-1:0]                 done_reason_r;
  logic        [NUM_JOB_SLOTS-1:0][     BAG_W-1:0] done_bag_r;
  logic        [   JOB_SLOT_W-1:0]                 head_slot;
  logic        [    WR_SLOT_W-1:0]                 head_ws;
  logic                                            head_written;
  logic                                            head_failed;
  logic        [      QUEUE_W-1:0]                 head_queue;
  job_end_t                                        job_end;
  fin_job_t                                        fin;
  logic        [   JOB_SLOT_W-1:0]                 issue_slot;
  logic                                            order_empty;
  logic                                            order_pending;

  // Write slots, one per job slot and one for commands
  logic        [     WR_SLOTS-1:0]                 ws_busy;
  logic        [     WR_SLOTS-1:0][CTRL_GEN_W-1:0] ws_gen;
  logic        [     WR_SLOTS-1:0]                 written_r;
  logic        [     WR_SLOTS-1:0]                 failed_r;
  logic        [     WR_SLOTS-1:0][   QUEUE_W-1:0] ws_queue_r;
  logic        [     WR_SLOTS-1:0][ JOB_TAG_W-1:0] ws_tag_r;
  logic        [     WR_SLOTS-1:0][   TABLE_W-1:0] ws_table_r;
  logic                                            expired;
  logic                                            retire_enable;
  logic                                            retire_valid;
  logic        [    WR_SLOT_W-1:0]                 retire_slot;

  // Record issue
  logic                                            aw_valid_r;
  logic                                            w_valid_r;
  logic        [    CTRL_ID_W-1:0]                 aw_id_r;
  logic        [       ADDR_W-1:0]                 aw_addr_r;
  cpl_record_t                                     w_record_r;
  logic                                            issue_free;
  logic                                            cmd_issue;
  logic                                            job_issue;
  logic                                            issue;
  logic        [    WR_SLOT_W-1:0]                 issue_ws;
  logic        [      QUEUE_W-1:0]                 issue_queue;
  logic        [      TABLE_W-1:0]                 issue_table;
  logic        [   RING_PTR_W-1:0]                 issue_index;
  logic        [   RING_PTR_W-1:0]                 issue_mask;
  cpl_record_t                                     job_record;
  cpl_record_t                                     issue_record;
  logic        [   NUM_QUEUES-1:0][RING_PTR_W-1:0] write_ptr_r;
  logic        [   NUM_QUEUES-1:0][RING_PTR_W-1:0] cpl_tail_r;
  logic        [   NUM_QUEUES-1:0]                 cpl_event_r;

  // Response stage
  logic                                            bready_r;
  logic                                            b_take;
  logic                                            b_take_retiring;
  logic                                            b_gap;
  logic                                            b_valid_r;
  logic        [    CTRL_ID_W-1:0]                 b_id_r;
  logic        [              1:0]                 b_resp_r;
  logic        [   CTRL_TXN_W-1:0]                 b_txn;
  logic        [    WR_SLOT_W-1:0]                 b_slot;
  logic                                            b_busy;
  logic        [   CTRL_GEN_W-1:0]                 issue_gen;
  logic        [   CTRL_GEN_W-1:0]                 b_gen;
  logic                                            b_match;
  logic                                            b_done;

  // Retirement and events
  logic                                            cmd_retire;
  logic                                            job_retire;
  logic        [      QUEUE_W-1:0]                 retire_queue;
  logic                                            err_valid_r;
  err_event_t                                      err_event_r;
  logic                                            err_load;
  logic                                            failed_found;
  logic        [    WR_SLOT_W-1:0]                 failed_slot;
  logic        [      QUEUE_W-1:0]                 failed_queue;
  logic        [    JOB_TAG_W-1:0]                 failed_tag;
  logic        [      TABLE_W-1:0]                 failed_table;
  logic        [     WR_SLOTS-1:0]                 failed_onehot;

  assign head_slot = order_r[head_r[JOB_SLOT_W-1:0]];
  assign head_ws = WR_SLOT_W'(head_slot);
  assign issue_slot = order_r[issue_r[JOB_SLOT_W-1:0]];
  assign order_empty = head_r == tail_r;
  assign order_pending = issue_r != tail_r;

  // Record of the next job in order
  assign job_end = i_csr_job_end[issue_slot];
  assign fin = i_fin_job[issue_slot];

  always_comb begin
    job_record = '0;
    job_record.opcode = i_slot_opcode[issue_slot];
    job_record.queue_index = i_job_ctx[issue_slot].queue;
    job_record.tag = i_job_ctx[issue_slot].tag;
    job_record.bags_out = fin.bags[15:0];
    job_record.poisoned = fin.poisoned[15:0];
    job_record.skipped = i_agen_skipped[issue_slot];

    // Rejections and aborts dominate, then poisoned bags, then the output
    // writes. An UPDATE counts entries in the bag fields, and its row writes
    // are of row bags.
    if (i_slot_reject[issue_slot]) begin
      job_record.status = STATUS_REJECTED;
      job_record.reason = i_slot_reason[issue_slot];
    end else if (job_end.status == STATUS_REJECTED || job_end.status == STATUS_ABORTED) begin
      job_record.status = job_end.status;
      job_record.reason = job_end.reason;
      job_record.index  = job_end.position;
    end else if (fin.poisoned != '0) begin
      job_record.status = STATUS_ERROR;
      job_record.reason = fin.first_reason;
      job_record.index  = fin.first_index;
      job_record.bag    = fin.first_bag;
      job_record.row_bag = i_job_ctx[issue_slot].update && fin.first_row_bag;
    end else if (done_reason_r[issue_slot] != ERR_NONE) begin
      job_record.status = STATUS_ERROR;
      job_record.reason = done_reason_r[issue_slot];
      job_record.bag    = done_bag_r[issue_slot];
      job_record.row_bag = i_job_ctx[issue_slot].update;
    end else begin
      job_record.status = STATUS_OK;
      job_record.reason = ERR_NONE;
    end
  end

  // Commands go first, since their queue waits on them
  assign issue_free = (!aw_valid_r || i_m_ctrl_awready) && (!w_valid_r || i_m_ctrl_wready);
  assign cmd_issue = issue_free && i_cmd_valid && !ws_busy[WR_SLOT_CMD] && !written_r[WR_SLOT_CMD];
  assign job_issue = issue_free && !cmd_issue && order_pending && done_r[issue_slot];
  assign issue = cmd_issue || job_issue;
  assign o_cmd_ready = cmd_issue;

  always_comb begin
    if (cmd_issue) begin
      issue_ws = WR_SLOT_W'(WR_SLOT_CMD);
      issue_queue = i_cmd_queue;
      issue_table = '0;
      issue_record = '0;
      issue_record.status = STATUS_OK;
      issue_record.reason = ERR_NONE;
      issue_record.opcode = i_cmd_opcode;
      issue_record.queue_index = i_cmd_queue;
      issue_record.tag = i_cmd_tag;
    end else begin
      issue_ws = WR_SLOT_W'(issue_slot);
      issue_queue = i_job_ctx[issue_slot].queue;
      issue_table = i_job_ctx[issue_slot].table_id;
      issue_record = job_record;
    end
  end

  // Ring position: CPL_TAIL plus the records already on their way
  always_comb begin
    issue_mask = '1;
    if (i_queue_cfg[issue_queue].cpl_size_log2 < RING_SIZE_W'(RING_PTR_W)) begin
      issue_mask = ~(RING_PTR_W'('1) << i_queue_cfg[issue_queue].cpl_size_log2);
    end
    issue_index = write_ptr_r[issue_queue] & issue_mask;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_valid_r <= 1'b0;
      w_valid_r  <= 1'b0;
    end else begin
      if (issue) begin
        aw_valid_r <= 1'b1;
        w_valid_r  <= 1'b1;
      end else begin
        if (i_m_ctrl_awready) begin
          aw_valid_r <= 1'b0;
        end
        if (i_m_ctrl_wready) begin
          w_valid_r <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      aw_id_r <= {issue_gen, CTRL_TXN_W'(issue_ws)};
      aw_addr_r <= {
        i_queue_cfg[issue_queue].cpl_base[ADDR_W-1:CPL_ENTRY_SHIFT]
            + (ADDR_W - CPL_ENTRY_SHIFT)'(issue_index),
        CPL_ENTRY_SHIFT'(0)
      };
      w_record_r <= issue_record;
    end
  end

  assign o_m_ctrl_awvalid = aw_valid_r;
  assign o_m_ctrl_awid = aw_id_r;
  assign o_m_ctrl_awaddr = aw_addr_r;
  assign o_m_ctrl_awlen = 8'd0;
  assign o_m_ctrl_awsize = CTRL_SIZE;
  assign o_m_ctrl_awburst = BURST_INCR;
  assign o_m_ctrl_wvalid = w_valid_r;
  assign o_m_ctrl_wdata = w_record_r;
  assign o_m_ctrl_wstrb = '1;
  assign o_m_ctrl_wlast = 1'b1;

  // Write slots, generations and ages
  nh_qmgr_wdog #(
      .N(WR_SLOTS)
  ) u_wdog (
      .i_clk,
      .i_rst_n,
      .i_limit          (i_wdog_ctrl),
      .i_alloc_valid    (issue),
      .i_alloc_idx      (issue_ws),
      .i_done_valid     (b_done),
      .i_done_idx       (b_slot),
      .i_retire_enable  (retire_enable),
      .i_retire_keep_gen(1'b0),
      .o_expired        (expired),
      .o_retire_valid   (retire_valid),
      .o_retire_idx     (retire_slot),
      .o_busy           (ws_busy),
      .o_gen            (ws_gen)
  );

  // A retirement waits while the slot's own B is in the B register or a B
  // with its slot number is being taken, so a response that comes in the cycle
  // of retirement wins and a slot never ends twice.
  assign b_take = i_m_ctrl_bvalid && bready_r;
  assign b_take_retiring = b_take && i_m_ctrl_bid[CTRL_TXN_W-1:0] == CTRL_TXN_W'(retire_slot);
  assign retire_enable = !(b_done && b_slot == retire_slot) && !b_take_retiring;

  // B responses are registered, then matched by slot and generation. Ready
  // stays high through retirements, except for one cycle after a B with the
  // number of the slot due to retire was taken. The retirement then goes ahead
  // unless that B ends the slot, so stale responses can't hold it off.
  assign b_gap = expired && b_take_retiring;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bready_r  <= 1'b0;
      b_valid_r <= 1'b0;
    end else begin
      bready_r  <= !b_gap && !i_late_hold;
      b_valid_r <= b_take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (b_take) begin
      b_id_r   <= i_m_ctrl_bid;
      b_resp_r <= i_m_ctrl_bresp;
    end
  end

  assign o_m_ctrl_bready = bready_r;

  assign b_txn = b_id_r[CTRL_TXN_W-1:0];
  assign b_slot = b_txn[WR_SLOT_W-1:0];

  // Slot fields by index. There are five write slots, so every read is a
  // decoded select that never reaches past the last one.
  always_comb begin
    issue_gen = '0;
    b_busy = 1'b0;
    b_gen = '0;
    head_written = 1'b0;
    head_failed = 1'b0;
    head_queue = '0;
    failed_queue = '0;
    failed_tag = '0;
    failed_table = '0;
    for (int slot = 0; slot < WR_SLOTS; slot++) begin
      if (int'(issue_ws) == slot) begin
        issue_gen = ws_gen[slot];
      end
      if (int'(b_txn) == slot) begin
        b_busy = ws_busy[slot];
        b_gen  = ws_gen[slot];
      end
      if (int'(head_slot) == slot) begin
        head_written = written_r[slot];
        head_failed  = failed_r[slot];
        head_queue   = ws_queue_r[slot];
      end
      if (int'(failed_slot) == slot) begin
        failed_queue = ws_queue_r[slot];
        failed_tag   = ws_tag_r[slot];
        failed_table = ws_table_r[slot];
      end
    end
  end
  assign b_match = b_busy && (b_gen == b_id_r[CTRL_TXN_W+:CTRL_GEN_W]);
  assign b_done = b_valid_r && b_match;
  assign o_late = b_valid_r && !b_match;

  // Retire commands first, then the oldest job once its record is in
  assign cmd_retire = written_r[WR_SLOT_CMD] && !failed_r[WR_SLOT_CMD];
  assign job_retire = !cmd_retire && !order_empty && head_written && !head_failed;
  assign retire_queue = cmd_retire ? ws_queue_r[WR_SLOT_CMD] : head_queue;

  nh_find_first #(
      .N(WR_SLOTS)
  ) u_failed (
      .i_vec   (failed_r),
      .o_found (failed_found),
      .o_idx   (failed_slot),
      .o_onehot(failed_onehot)
  );

  assign err_load = failed_found && (!err_valid_r || i_err_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      order_r     <= '0;
      head_r      <= '0;
      issue_r     <= '0;
      tail_r      <= '0;
      done_r      <= '0;
      written_r   <= '0;
      failed_r    <= '0;
      ws_queue_r  <= '0;
      write_ptr_r <= '0;
      cpl_tail_r  <= '0;
      cpl_event_r <= '0;
      err_valid_r <= 1'b0;
    end else begin
      if (i_push_valid) begin
        order_r[tail_r[JOB_SLOT_W-1:0]] <= i_push_slot;
        tail_r <= tail_r + 1'b1;
        done_r[i_push_slot] <= 1'b0;
      end
      if (i_job_done_valid) begin
        done_r[i_job_done.slot] <= 1'b1;
      end

      if (issue) begin
        ws_queue_r[issue_ws] <= issue_queue;
        write_ptr_r[issue_queue] <= write_ptr_r[issue_queue] + 1'b1;
      end
      if (job_issue) begin
        issue_r <= issue_r + 1'b1;
      end

      // A failed or timed-out record counts as written
      if (b_done) begin
        written_r[b_slot] <= 1'b1;
        failed_r[b_slot]  <= b_resp_r[1];
      end
      if (retire_valid) begin
        written_r[retire_slot] <= 1'b1;
        failed_r[retire_slot]  <= 1'b1;
      end
      if (err_load) begin
        failed_r[failed_slot] <= 1'b0;
      end

      if (cmd_retire) begin
        written_r[WR_SLOT_CMD] <= 1'b0;
      end
      if (job_retire) begin
        written_r[head_ws] <= 1'b0;
        head_r <= head_r + 1'b1;
      end
      for (int queue = 0; queue < NUM_QUEUES; queue++) begin
        cpl_event_r[queue] <= (cmd_retire || job_retire) && (int'(retire_queue) == queue);
        if (i_queue_clear[queue]) begin
          write_ptr_r[queue] <= '0;
          cpl_tail_r[queue]  <= '0;
        end else if ((cmd_retire || job_retire) && int'(retire_queue) == queue) begin
          cpl_tail_r[queue] <= cpl_tail_r[queue] + 1'b1;
        end
      end

      if (err_load) begin
        err_valid_r <= 1'b1;
      end else if (i_err_ready) begin
        err_valid_r <= 1'b0;
      end
    end
  end

  // Write reason and event fields of each slot
  always_ff @(posedge i_clk) begin
    if (i_job_done_valid) begin
      done_reason_r[i_job_done.slot] <= i_job_done.write_reason;
      done_bag_r[i_job_done.slot]    <= i_job_done.write_bag;
    end
    if (issue) begin
      ws_tag_r[issue_ws]   <= issue_record.tag;
      ws_table_r[issue_ws] <= issue_table;
    end
    if (err_load) begin
      err_event_r          <= '0;
      err_event_r.reason   <= ERR_CPL_WRITE;
      err_event_r.queue    <= failed_queue;
      err_event_r.job_tag  <= failed_tag;
      err_event_r.table_id <= failed_table;
    end
  end

  assign o_job_retire = job_retire;
  assign o_job_retire_slot = head_slot;
  assign o_cmd_retire = cmd_retire;
  assign o_retire_queue = retire_queue;
  assign o_cpl_tail = cpl_tail_r;
  assign o_cpl_event = cpl_event_r;
  assign o_err_valid = err_valid_r;
  assign o_err_event = err_event_r;

  logic unused_cpl;
  assign unused_cpl = ^{failed_onehot, b_resp_r[0], job_end.bags, fin.bags[BAG_W]};

`ifndef SYNTHESIS
  // A simulator may see a clock edge before reset is applied, so the checks
  // start with the first reset edge
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge i_clk) reset_seen <= reset_seen || !i_rst_n;

  a_aw_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      o_m_ctrl_awvalid && !i_m_ctrl_awready |=> o_m_ctrl_awvalid && $stable(
      {o_m_ctrl_awid, o_m_ctrl_awaddr}
  ))
  else $error("nh_qmgr_cpl: AW changed before it was accepted");

  a_w_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      o_m_ctrl_wvalid && !i_m_ctrl_wready |=> o_m_ctrl_wvalid && $stable(
      o_m_ctrl_wdata
  ))
  else $error("nh_qmgr_cpl: W changed before it was accepted");

  a_err_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      o_err_valid && !i_err_ready |=> o_err_valid && $stable(
      o_err_event
  ))
  else $error("nh_qmgr_cpl: error event changed before it was accepted");

  a_order_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      i_push_valid |-> (tail_r - head_r) < ORDER_PTR_W'(NUM_JOB_SLOTS))
  else $error("nh_qmgr_cpl: more jobs in order than job slots");

  a_done_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      i_job_done_valid |-> !done_r[i_job_done.slot])
  else $error("nh_qmgr_cpl: job done twice for slot %0d", i_job_done.slot);

  a_pointers_ordered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen) (issue_r - head_r) <= (tail_r - head_r))
  else $error("nh_qmgr_cpl: issue pointer outside the order queue");

  a_gap_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      !o_m_ctrl_bready && !i_late_hold |=> o_m_ctrl_bready)
  else $error("nh_qmgr_cpl: B held off two cycles for a retirement");

  a_retire_not_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      retire_valid |-> !b_take_retiring && !(b_done && b_slot == retire_slot))
  else $error("nh_qmgr_cpl: write slot %0d retired beside its own response", retire_slot);

  a_written_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen) b_done |-> !written_r[b_slot])
  else $error("nh_qmgr_cpl: second response for write slot %0d", b_slot);

  a_no_valid_in_reset :
  assert property (@(posedge i_clk) !i_rst_n && reset_seen |=> !o_m_ctrl_awvalid && !o_m_ctrl_wvalid
      && !o_m_ctrl_bready && !o_err_valid)
  else $error("nh_qmgr_cpl: valid or ready high in reset");
`endif

endmodule
