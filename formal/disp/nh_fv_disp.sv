// Formal harness for nh_qmgr's dispatch: nh_qmgr_disp, nh_qmgr_slots,
// nh_qmgr_cmd and the per-queue state of nh_qmgr, with the ring fetch, the
// control reads and the completion unit cut free and held to what their own
// proofs show. Every job taken goes to nh_csr once, or to nh_pf if it is a
// PREFETCH that passed its checks, keeps its slot and its record fields until
// its record retires, and an aborted or reset queue takes no job and holds up
// no other queue beyond its jobs in flight. An UPDATE is taken only from a
// drained queue while no other UPDATE is in flight, its queue takes nothing
// more until its record retires, and it reaches nh_csr after its start walk.
module nh_fv_disp
  import nh_pkg::*;
  import nh_qmgr_pkg::*;
(
    input logic                                  i_clk,
    input logic                                  i_rst_n,
    input queue_cfg_t [NUM_QUEUES-1:0]           i_queue_cfg,
    input logic       [NUM_QUEUES-1:0]           i_queue_abort,
    input logic       [NUM_QUEUES-1:0]           i_queue_reset,
    input logic                                  i_tdesc_req_ready,
    input logic                                  i_tdesc_rsp_offer,
    input tdesc_rsp_t                            i_tdesc_rsp,
    input logic                                  i_dispatch_ready,
    input job_end_t   [NUM_JOB_SLOTS-1:0]        i_csr_job_end,
    input logic                                  i_done_offer,
    input logic       [   JOB_SLOT_W-1:0]        i_done_slot,
    input logic       [    BAG_W-1:0]            i_done_bag,
    input logic                                  i_done_fail,
    input logic                                  i_inv_ready,
    input logic                                  i_inv_done_offer,
    input logic                                  i_err_ready,
    input logic                                  i_track,

    // Control master responses, which reach only the cut units in the proof
    input logic                                  i_arready,
    input logic                                  i_rvalid,
    input logic       [    CTRL_ID_W-1:0]        i_rid,
    input logic       [  CTRL_DATA_W-1:0]        i_rdata,
    input logic       [              1:0]        i_rresp,
    input logic                                  i_rlast,
    input logic                                  i_awready,
    input logic                                  i_wready,
    input logic                                  i_bvalid,
    input logic       [    CTRL_ID_W-1:0]        i_bid,
    input logic       [       WDOG_W-1:0]        i_wdog_ctrl
);

  localparam int ORDER_W = JOB_SLOT_W + 1;
  localparam int COUNT_W = 3;

  // States of nh_qmgr_disp and nh_qmgr_cmd, for the contract and the helpers
  localparam logic [2:0] DISP_IDLE_S = 3'd0;
  localparam logic [2:0] DISP_LOOKUP_S = 3'd1;
  localparam logic [2:0] DISP_WAIT_S = 3'd2;
  localparam logic [2:0] DISP_CHECK_S = 3'd3;
  localparam logic [2:0] DISP_SEND_S = 3'd4;
  localparam logic [2:0] INV_SEND_S = 3'd2;
  localparam logic [2:0] INV_WAIT_S = 3'd3;
  localparam logic [2:0] INV_RECORD_S = 3'd4;
  localparam logic [2:0] INV_WRITTEN_S = 3'd5;
  localparam logic [3:0] UPD_IDLE_S = 4'd0;
  localparam logic [3:0] UPD_START_WAIT_S = 4'd3;
  localparam logic [3:0] UPD_DISPATCH_S = 4'd4;
  localparam logic [3:0] UPD_RUN_S = 4'd5;
  localparam logic [3:0] UPD_END_PREP_S = 4'd6;
  localparam logic [3:0] UPD_END_WAIT_S = 4'd8;
  localparam logic [3:0] UPD_DONE_S = 4'd10;

  logic                                       tdesc_req_valid;
  logic                   [      TABLE_W-1:0] tdesc_req_table;
  logic                                       tdesc_rsp_valid;
  job_ctx_t               [NUM_JOB_SLOTS-1:0] job_ctx;
  logic                                       job_start_valid;
  logic                   [   JOB_SLOT_W-1:0] job_start_slot;
  logic                                       dispatch_valid;
  dispatch_t                                  dispatch;
  logic                                       pf_cmd_valid;
  pf_cmd_t                                    pf_cmd;
  logic                                       pf_pass;
  logic                                       abort_valid;
  logic                   [   JOB_SLOT_W-1:0] abort_slot;
  queue_status_t          [   NUM_QUEUES-1:0] queue_status;
  logic                                       job_done_valid;
  job_done_t                                  job_done;
  logic                                       inv_valid;
  inv_req_t                                   inv;
  logic                                       inv_done;
  logic                                       err_valid;
  err_event_t                                 err_event;
  logic                                       unused_outputs;
  logic                                       arvalid;
  logic                   [    CTRL_ID_W-1:0] arid;
  logic                   [            7:0] arlen;
  logic                                       rready;
  logic                                       awvalid;
  logic                   [    CTRL_ID_W-1:0] awid;
  logic                                       wvalid;
  logic                                       bready;

  // Harness record of the jobs sent to nh_csr, in order, until they retire
  logic                   [NUM_JOB_SLOTS-1:0] pushed_r;
  logic                   [NUM_JOB_SLOTS-1:0] out_done_r;
  logic                   [NUM_JOB_SLOTS-1:0] done_r;
  logic                   [NUM_JOB_SLOTS-1:0][JOB_SLOT_W-1:0] order_r;
  logic                   [      ORDER_W-1:0] head_r;
  logic                   [      ORDER_W-1:0] tail_r;
  logic                   [   JOB_SLOT_W-1:0] head_slot;
  logic                                       lookup_r;
  logic                                       cmd_written_r;
  logic                                       inv_out_r;

  // UPDATEs taken, by slot, until they retire, and the start walk of each
  logic                   [NUM_JOB_SLOTS-1:0] update_slot_r;
  logic                   [NUM_JOB_SLOTS-1:0] start_walked_r;
  logic                                       take_update;
  logic                                       upd_state_walk;
  logic                   [NUM_JOB_SLOTS-1:0] end_walked_r;
  logic                   [NUM_JOB_SLOTS-1:0] out_fail_r;
  logic                   [NUM_JOB_SLOTS-1:0] marked_r;
  logic                   [   NUM_QUEUES-1:0] update_queue;
  logic                   [   NUM_QUEUES-1:0] update_barred;

  assign head_slot = order_r[head_r[JOB_SLOT_W-1:0]];
  assign tdesc_rsp_valid = i_rst_n && i_tdesc_rsp_offer && lookup_r;
  // A PREFETCH that passed makes its own done inside nh_qmgr, and nh_out ends
  // every other job once
  assign job_done_valid = i_rst_n && i_done_offer && pushed_r[i_done_slot]
      && !out_done_r[i_done_slot] && !u_dut.slot_pf_r[i_done_slot];

  always_comb begin
    job_done = '0;
    job_done.slot = i_done_slot;
    job_done.write_reason = i_done_fail ? ERR_OUT_WRITE : ERR_NONE;
    job_done.write_bag = i_done_bag;
  end

  nh_qmgr u_dut (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .o_m_ctrl_awvalid   (awvalid),
      .i_m_ctrl_awready   (i_awready),
      .o_m_ctrl_awid      (awid),
      .o_m_ctrl_awaddr    (),
      .o_m_ctrl_awlen     (),
      .o_m_ctrl_awsize    (),
      .o_m_ctrl_awburst   (),
      .o_m_ctrl_wvalid    (wvalid),
      .i_m_ctrl_wready    (i_wready),
      .o_m_ctrl_wdata     (),
      .o_m_ctrl_wstrb     (),
      .o_m_ctrl_wlast     (),
      .i_m_ctrl_bvalid    (i_bvalid),
      .o_m_ctrl_bready    (bready),
      .i_m_ctrl_bid       (i_bid),
      .i_m_ctrl_bresp     ('0),
      .o_m_ctrl_arvalid   (arvalid),
      .i_m_ctrl_arready   (i_arready),
      .o_m_ctrl_arid      (arid),
      .o_m_ctrl_araddr    (),
      .o_m_ctrl_arlen     (arlen),
      .o_m_ctrl_arsize    (),
      .o_m_ctrl_arburst   (),
      .i_m_ctrl_rvalid    (i_rvalid),
      .o_m_ctrl_rready    (rready),
      .i_m_ctrl_rid       (i_rid),
      .i_m_ctrl_rdata     (i_rdata),
      .i_m_ctrl_rresp     (i_rresp),
      .i_m_ctrl_rlast     (i_rlast),
      .i_queue_cfg        (i_queue_cfg),
      .i_queue_abort      (i_queue_abort),
      .i_queue_reset      (i_queue_reset),
      .o_queue_status     (queue_status),
      .o_cpl_event        (),
      .i_wdog_ctrl        (i_wdog_ctrl),
      .o_tdesc_req_valid  (tdesc_req_valid),
      .i_tdesc_req_ready  (i_tdesc_req_ready),
      .o_tdesc_req_table  (tdesc_req_table),
      .i_tdesc_rsp_valid  (tdesc_rsp_valid),
      .i_tdesc_rsp        (i_tdesc_rsp),
      .o_job_ctx          (job_ctx),
      .o_job_start_valid  (job_start_valid),
      .o_job_start_slot   (job_start_slot),
      .o_dispatch_valid   (dispatch_valid),
      .i_dispatch_ready   (i_dispatch_ready),
      .o_dispatch         (dispatch),
      .o_abort_valid      (abort_valid),
      .o_abort_slot       (abort_slot),
      .i_ctrl_rd_req_valid(1'b0),
      .o_ctrl_rd_req_ready(),
      .i_ctrl_rd_req      ('0),
      .o_ctrl_rd_rsp_valid(),
      .o_ctrl_rd_rsp      (),
      .i_csr_job_end      (i_csr_job_end),
      .i_agen_skipped     ('0),
      .i_fin_job          ('0),
      .i_job_done_valid   (job_done_valid),
      .i_job_done         (job_done),
      .o_inv_valid        (inv_valid),
      .i_inv_ready        (i_inv_ready),
      .o_inv              (inv),
      .i_inv_done         (inv_done),
      .o_err_valid        (err_valid),
      .i_err_ready        (i_err_ready),
      .o_err_event        (err_event),
      .o_pf_cmd_valid     (pf_cmd_valid),
      .o_pf_cmd           (pf_cmd),
      .o_pf_drop_queue    (),
      .i_ways_write       ('0),
      .i_commit_valid     (1'b0),
      .i_commit_table     ('0),
      .i_list_req_valid   (1'b0),
      .o_list_req_ready   (),
      .i_list_req         ('0),
      .o_list_rsp_valid   (),
      .o_list_rsp         ()
  );

  assign unused_outputs = ^{tdesc_req_table, queue_status, inv, err_valid, err_event, arvalid, arid,
      arlen, rready, awvalid, awid, wvalid, bready,
      pf_cmd.tdesc, pf_cmd.idx64, pf_cmd.count, pf_cmd.cache_ways, pf_cmd.dropped};

  // The slot in DISP_SEND holds a PREFETCH that passed, which goes to nh_pf
  // without waiting for nh_csr
  assign pf_pass = u_dut.slot_opcode[u_dut.disp_dispatch.slot] == OP_PREFETCH
      && !u_dut.disp_dispatch.reject;

  // The cache takes one invalidate at a time and reports it done at the
  // earliest the cycle after it took it
  assign inv_done = i_rst_n && i_inv_done_offer && inv_out_r;

  assign take_update = u_dut.take_job && u_dut.hold_reason[u_dut.grant_queue] == ERR_NONE
      && u_dut.hold_desc[u_dut.grant_queue].opcode == OP_UPDATE;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pushed_r      <= '0;
      out_done_r    <= '0;
      done_r        <= '0;
      inv_out_r     <= 1'b0;
      update_slot_r <= '0;
      start_walked_r <= '0;
      end_walked_r  <= '0;
      out_fail_r    <= '0;
      marked_r      <= '0;
      order_r       <= '0;
      head_r        <= '0;
      tail_r        <= '0;
      lookup_r      <= 1'b0;
      cmd_written_r <= 1'b0;
    end else begin
      if (u_dut.job_retire) begin
        pushed_r[u_dut.job_retire_slot] <= 1'b0;
        out_done_r[u_dut.job_retire_slot] <= 1'b0;
        done_r[u_dut.job_retire_slot] <= 1'b0;
        update_slot_r[u_dut.job_retire_slot] <= 1'b0;
        head_r <= head_r + 1'b1;
      end
      if (take_update) begin
        update_slot_r[u_dut.free_slot] <= 1'b1;
        start_walked_r[u_dut.free_slot] <= 1'b0;
        end_walked_r[u_dut.free_slot] <= 1'b0;
        marked_r[u_dut.free_slot] <= 1'b0;
      end
      if (u_dut.o_table_bad_valid) begin
        marked_r[u_dut.u_upd.slot_r] <= 1'b1;
      end
      if (u_dut.u_upd.upd_inv_done && u_dut.u_upd.state_r == UPD_START_WAIT_S) begin
        start_walked_r[u_dut.u_upd.slot_r] <= 1'b1;
      end
      if (u_dut.u_upd.upd_inv_done && u_dut.u_upd.state_r == UPD_END_WAIT_S) begin
        end_walked_r[u_dut.u_upd.slot_r] <= 1'b1;
      end
      if (inv_valid && i_inv_ready) begin
        inv_out_r <= 1'b1;
      end else if (inv_done) begin
        inv_out_r <= 1'b0;
      end
      if (job_start_valid) begin
        pushed_r[job_start_slot] <= 1'b1;
        out_done_r[job_start_slot] <= 1'b0;
        done_r[job_start_slot] <= 1'b0;
        order_r[tail_r[JOB_SLOT_W-1:0]] <= job_start_slot;
        tail_r <= tail_r + 1'b1;
      end
      if (job_done_valid) begin
        out_done_r[i_done_slot] <= 1'b1;
        out_fail_r[i_done_slot] <= i_done_fail;
      end
      if (u_dut.done_valid) begin
        done_r[u_dut.done.slot] <= 1'b1;
      end
      if (tdesc_req_valid && i_tdesc_req_ready) begin
        lookup_r <= 1'b1;
      end else if (tdesc_rsp_valid) begin
        lookup_r <= 1'b0;
      end
      if (u_dut.cmd_valid && u_dut.cmd_ready) begin
        cmd_written_r <= 1'b1;
      end else if (u_dut.cmd_retire) begin
        cmd_written_r <= 1'b0;
      end
    end
  end

  // Busy slots of each queue, as nh_qmgr_slots holds them, and the queues
  // with an UPDATE in flight
  logic [NUM_QUEUES-1:0][COUNT_W-1:0] slot_jobs;

  always_comb begin
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      slot_jobs[queue] = '0;
      update_queue[queue] = 1'b0;
      for (int slot = 0; slot < NUM_JOB_SLOTS; slot++) begin
        slot_jobs[queue] += COUNT_W'(u_dut.slot_busy[slot]
            && int'(u_dut.u_slots.queue_r[slot]) == queue);
        if (update_slot_r[slot] && int'(u_dut.u_slots.queue_r[slot]) == queue) begin
          update_queue[queue] = 1'b1;
        end
      end
      update_barred[queue] = update_queue[queue] && u_dut.taken[queue];
    end
  end

  // The UPDATE sequencer holds a slot not yet sent to nh_csr
  assign upd_state_walk = u_dut.u_upd.state_r != UPD_IDLE_S
      && u_dut.u_upd.state_r <= UPD_DISPATCH_S;

  // A queue is drained with no job in its slots and no command on its way
  logic [NUM_QUEUES-1:0] drained;

  always_comb begin
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      drained[queue] = slot_jobs[queue] == '0 && !u_dut.cmd_busy_r[queue];
    end
  end

  // Queues stopped by an abort or reset: from the request until PAUSE has
  // been seen set and is cleared again, or until the reset has completed
  logic [NUM_QUEUES-1:0] stop_r;
  logic [NUM_QUEUES-1:0] pause_seen_r;
  logic [NUM_QUEUES-1:0] resetting_seen_r;
  logic [NUM_QUEUES-1:0] released;
  logic [NUM_QUEUES-1:0] stopped;

  // Clearing PAUSE resumes the queue in the same cycle
  always_comb begin
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      released[queue] = pause_seen_r[queue] && !i_queue_cfg[queue].pause
          || resetting_seen_r[queue] && !queue_status[queue].resetting;
      stopped[queue] = stop_r[queue] && !released[queue];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stop_r           <= '0;
      pause_seen_r     <= '0;
      resetting_seen_r <= '0;
    end else begin
      for (int queue = 0; queue < NUM_QUEUES; queue++) begin
        resetting_seen_r[queue] <= queue_status[queue].resetting;
        if (stop_r[queue] && i_queue_cfg[queue].pause) begin
          pause_seen_r[queue] <= 1'b1;
        end
        if (released[queue]) begin
          stop_r[queue]       <= 1'b0;
          pause_seen_r[queue] <= 1'b0;
        end
        if (i_queue_abort[queue] || i_queue_reset[queue]) begin
          stop_r[queue]       <= 1'b1;
          pause_seen_r[queue] <= 1'b0;
        end
      end
    end
  end

  // Tracked job, from its take to its retirement
  typedef enum logic [1:0] {
    TRACK_IDLE,
    TRACK_LIVE,
    TRACK_DONE
  } track_state_e;

  track_state_e                     track_r;
  logic                             track_first_done_r;
  logic         [   JOB_SLOT_W-1:0] track_slot_r;
  logic         [      QUEUE_W-1:0] track_queue_r;
  err_reason_e                      track_ring_reason_r;
  logic                             track_sent_r;
  logic                             track_handed_r;
  logic                             track_handoff;
  logic         [              2:0] track_busy_r;
  logic                             track_take;
  logic                             track_start;
  logic                             track_retire;
  logic                             disp_stall;
  job_ctx_t                         track_ctx_r;
  logic         [              3:0] track_opcode_r;
  logic                             track_reject_r;
  err_reason_e                      track_reason_r;

  assign track_take = u_dut.take_job && i_track && track_r != TRACK_LIVE;
  assign track_start = track_r == TRACK_LIVE && job_start_valid && job_start_slot == track_slot_r;
  assign track_retire = track_r == TRACK_LIVE && u_dut.job_retire
      && u_dut.job_retire_slot == track_slot_r;
  assign track_handoff = track_r == TRACK_LIVE && u_dut.upd_start_valid
      && u_dut.upd_start.slot == track_slot_r;

  // A cycle in which dispatch waits on the table lookup, on the error
  // register, on nh_csr or on an UPDATE's send to nh_csr. A PREFETCH or an
  // UPDATE that passed waits in DISP_SEND only for that send.
  assign disp_stall = u_dut.u_disp.disp_state_r == DISP_LOOKUP_S && !i_tdesc_req_ready
      || u_dut.u_disp.disp_state_r == DISP_WAIT_S && !tdesc_rsp_valid
      || u_dut.u_disp.disp_state_r == DISP_CHECK_S && u_dut.u_disp.check_reject
         && u_dut.u_disp.reject_pend_r
      || u_dut.u_disp.disp_state_r == DISP_SEND_S && (!u_dut.send_allow
         || !pf_pass && !u_dut.u_disp.upd_send_r && !i_dispatch_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      track_r             <= TRACK_IDLE;
      track_first_done_r  <= 1'b0;
      track_slot_r        <= '0;
      track_queue_r       <= '0;
      track_ring_reason_r <= ERR_NONE;
      track_sent_r        <= 1'b0;
      track_handed_r      <= 1'b0;
      track_busy_r        <= '0;
    end else begin
      track_first_done_r <= 1'b0;
      if (track_r == TRACK_LIVE && !track_sent_r && !track_handed_r && !disp_stall
          && track_busy_r != '1) begin
        track_busy_r <= track_busy_r + 1'b1;
      end
      if (track_start) begin
        track_sent_r <= 1'b1;
      end
      if (track_handoff) begin
        track_handed_r <= 1'b1;
      end
      if (track_retire) begin
        track_r            <= TRACK_DONE;
        track_first_done_r <= 1'b1;
      end
      if (track_take) begin
        track_r             <= TRACK_LIVE;
        track_slot_r        <= u_dut.free_slot;
        track_queue_r       <= u_dut.grant_queue;
        track_ring_reason_r <= u_dut.hold_reason[u_dut.grant_queue];
        track_sent_r        <= 1'b0;
        track_handed_r      <= 1'b0;
        track_busy_r        <= '0;
      end
    end
  end

  // Record fields of the tracked job, as sent
  always_ff @(posedge i_clk) begin
    if (track_start) begin
      track_ctx_r    <= job_ctx[track_slot_r];
      track_opcode_r <= u_dut.slot_opcode[track_slot_r];
      track_reject_r <= u_dut.slot_reject[track_slot_r];
      track_reason_r <= u_dut.slot_reason[track_slot_r];
    end
  end

`ifdef FORMAL
  logic first_cycle_r = 1'b1;

  always_ff @(posedge i_clk) begin
    first_cycle_r <= 1'b0;
  end

  // Contract of the cut units, as their own proofs show it: nh_qmgr_cpl
  // retires jobs in the order sent, each once it is done, with its own
  // queue, and a command once its record was taken
  always_comb begin
    if (first_cycle_r) begin
      m_reset_first : assume (!i_rst_n);
    end
    if (i_rst_n) begin
      m_retire_order :
      assume (!u_dut.job_retire || head_r != tail_r && u_dut.job_retire_slot == head_slot
          && done_r[head_slot]);
      m_retire_one : assume (!(u_dut.job_retire && u_dut.cmd_retire));
      m_retire_queue :
      assume (!u_dut.job_retire || u_dut.retire_queue == job_ctx[u_dut.job_retire_slot].queue);
      m_cmd_ready : assume (!u_dut.cmd_ready || u_dut.cmd_valid);
      m_inv_one : assume (!(inv_out_r && i_inv_ready));
      m_cmd_retire :
      assume (!u_dut.cmd_retire || cmd_written_r && u_dut.retire_queue == u_dut.cmd_queue);
    end
  end

  // Helpers: the harness record against the slots and the dispatch state
  logic                     h_order_ok;
  logic [NUM_JOB_SLOTS-1:0] listed_slots;
  logic [NUM_JOB_SLOTS-1:0] slot_ok;
  logic [NUM_JOB_SLOTS-1:0] done_ok;
  logic                     upd_ok;
  logic                     ports_ok;

  always_comb begin
    h_order_ok = tail_r - head_r <= ORDER_W'(NUM_JOB_SLOTS);
    for (int place = 0; place < NUM_JOB_SLOTS; place++) begin
      for (int other = 0; other < NUM_JOB_SLOTS; other++) begin
        if (place != other && ORDER_W'(place) < tail_r - head_r
            && ORDER_W'(other) < tail_r - head_r) begin
          h_order_ok = h_order_ok && order_r[JOB_SLOT_W'(head_r)+JOB_SLOT_W'(place)]
              != order_r[JOB_SLOT_W'(head_r)+JOB_SLOT_W'(other)];
        end
      end
    end
    for (int slot = 0; slot < NUM_JOB_SLOTS; slot++) begin
      listed_slots[slot] = 1'b0;
      for (int place = 0; place < NUM_JOB_SLOTS; place++) begin
        if (ORDER_W'(place) < tail_r - head_r
            && order_r[JOB_SLOT_W'(head_r)+JOB_SLOT_W'(place)] == JOB_SLOT_W'(slot)) begin
          listed_slots[slot] = 1'b1;
        end
      end
      slot_ok[slot] = pushed_r[slot] == (u_dut.slot_busy[slot] && u_dut.slot_sent[slot])
          && (pushed_r[slot] || !done_r[slot] && !out_done_r[slot])
          && (!pushed_r[slot] || job_ctx[slot].queue == u_dut.u_slots.queue_r[slot])
          && (!update_slot_r[slot] || u_dut.slot_busy[slot]);
      // nh_out's done reaches the completion unit at once, except the UPDATE's
      done_ok[slot] = (!done_r[slot] || out_done_r[slot] || u_dut.slot_pf_r[slot])
          && (!out_done_r[slot] || done_r[slot] || u_dut.u_upd.state_r >= UPD_END_PREP_S
              && u_dut.u_upd.state_r <= UPD_DONE_S && u_dut.u_upd.slot_r == JOB_SLOT_W'(slot));
    end
    upd_ok = (u_dut.update_r == update_queue)
        && (u_dut.u_upd.state_r == UPD_IDLE_S || u_dut.u_upd.state_r <= UPD_DONE_S
            && u_dut.slot_busy[u_dut.u_upd.slot_r] && update_slot_r[u_dut.u_upd.slot_r]
            && start_walked_r[u_dut.u_upd.slot_r] == (u_dut.u_upd.state_r >= UPD_DISPATCH_S)
            && end_walked_r[u_dut.u_upd.slot_r] == (u_dut.u_upd.state_r > UPD_END_WAIT_S)
            && pushed_r[u_dut.u_upd.slot_r] == (u_dut.u_upd.state_r >= UPD_RUN_S)
            && out_done_r[u_dut.u_upd.slot_r] == (u_dut.u_upd.state_r >= UPD_END_PREP_S)
            && !done_r[u_dut.u_upd.slot_r]
            && (u_dut.u_upd.state_r < UPD_RUN_S || !u_dut.slot_pf_r[u_dut.u_upd.slot_r])
            && !u_dut.slot_reject[u_dut.u_upd.slot_r]
            && u_dut.slot_reason[u_dut.u_upd.slot_r] == ERR_NONE
            && u_dut.slot_opcode[u_dut.u_upd.slot_r] == OP_UPDATE
            && job_ctx[u_dut.u_upd.slot_r].queue == u_dut.u_slots.queue_r[u_dut.u_upd.slot_r]
            && u_dut.u_upd.table_r == job_ctx[u_dut.u_upd.slot_r].table_id
            && marked_r[u_dut.u_upd.slot_r] == (u_dut.u_upd.state_r == UPD_DONE_S
               && out_fail_r[u_dut.u_upd.slot_r])
            && (u_dut.u_upd.state_r < UPD_END_PREP_S || u_dut.u_upd.write_reason_r
                == (out_fail_r[u_dut.u_upd.slot_r] ? ERR_OUT_WRITE : ERR_NONE)))
        && (!upd_state_walk || u_dut.u_disp.disp_state_r == DISP_IDLE_S
            || u_dut.u_disp.disp_slot_r != u_dut.u_upd.slot_r)
        && (u_dut.u_disp.disp_state_r == DISP_IDLE_S
            || update_slot_r[u_dut.u_disp.disp_slot_r]
               == (u_dut.u_disp.disp_desc_r.opcode == OP_UPDATE))
        && (u_dut.u_disp.disp_state_r != DISP_SEND_S
            || u_dut.u_disp.upd_send_r == (update_slot_r[u_dut.u_disp.disp_slot_r]
               && !u_dut.u_disp.dispatch_r.reject))
        && (u_dut.u_disp.disp_state_r != DISP_SEND_S
            || u_dut.slot_opcode[u_dut.u_disp.disp_slot_r] == u_dut.u_disp.disp_desc_r.opcode
            && (u_dut.u_disp.dispatch_r.reject || u_dut.u_disp.dispatch_r.reason == ERR_NONE))
        && (u_dut.u_disp.disp_state_r != DISP_SEND_S || !u_dut.u_disp.upd_send_r
            || u_dut.u_upd.state_r == UPD_IDLE_S && !u_dut.u_disp.pf_send_r
            && !u_dut.u_disp.dispatch_r.reject);
    for (int slot = 0; slot < NUM_JOB_SLOTS; slot++) begin
      if (update_slot_r[slot]) begin
        upd_ok = upd_ok && slot_jobs[u_dut.u_slots.queue_r[slot]] == COUNT_W'(1)
            && !u_dut.cmd_busy_r[u_dut.u_slots.queue_r[slot]]
            && (!end_walked_r[slot] || start_walked_r[slot])
            && (u_dut.u_disp.disp_state_r == DISP_IDLE_S
                || u_dut.u_disp.disp_slot_r != JOB_SLOT_W'(slot)
                || !start_walked_r[slot] && !marked_r[slot]);
      end
      if (update_slot_r[slot] && start_walked_r[slot] && !(u_dut.u_upd.state_r != UPD_IDLE_S
          && u_dut.u_upd.slot_r == JOB_SLOT_W'(slot))) begin
        upd_ok = upd_ok && end_walked_r[slot] && done_r[slot] && marked_r[slot] == out_fail_r[slot];
      end
      if (update_slot_r[slot] && !start_walked_r[slot] && !(u_dut.u_upd.state_r != UPD_IDLE_S
          && u_dut.u_upd.slot_r == JOB_SLOT_W'(slot)) && pushed_r[slot]) begin
        upd_ok = upd_ok && u_dut.slot_reject[slot] && !end_walked_r[slot] && !marked_r[slot];
      end
    end
    // The shared ports: a lock belongs to the side that is still offering,
    // and the cache's one invalidate in flight to the side that waits on it
    ports_ok = !(u_dut.u_upd.disp_lock_r && u_dut.u_upd.upd_send_lock_r)
        && (!u_dut.u_upd.disp_lock_r || u_dut.u_disp.disp_state_r == DISP_SEND_S
            && !u_dut.u_disp.pf_send_r && !u_dut.u_disp.upd_send_r)
        && (!u_dut.u_upd.upd_send_lock_r || u_dut.u_upd.state_r == UPD_DISPATCH_S)
        && !(u_dut.u_upd.cmd_lock_r && u_dut.u_upd.upd_inv_lock_r)
        && (!u_dut.u_upd.cmd_lock_r || u_dut.u_cmd.inv_state_r == INV_SEND_S)
        && (!u_dut.u_upd.upd_inv_lock_r || u_dut.u_upd.upd_inv_valid)
        && (u_dut.u_cmd.inv_state_r == INV_WAIT_S) == (inv_out_r && !u_dut.u_upd.inv_owner_upd_r)
        && (u_dut.u_upd.state_r == UPD_START_WAIT_S || u_dut.u_upd.state_r == UPD_END_WAIT_S)
           == (inv_out_r && u_dut.u_upd.inv_owner_upd_r);
  end

  always_comb begin
    if (i_rst_n && !first_cycle_r) begin
      a_start_once : assert (!track_start || !track_sent_r);
      a_start_free :
      assert (!job_start_valid || u_dut.slot_busy[job_start_slot]
          && !u_dut.slot_sent[job_start_slot] && !pushed_r[job_start_slot]);
      a_start_fields :
      assert (!track_start || job_ctx[track_slot_r].queue == track_queue_r
          && dispatch.slot == track_slot_r
          && u_dut.slot_reject[track_slot_r] == dispatch.reject
          && u_dut.slot_reason[track_slot_r] == dispatch.reason
          && (track_ring_reason_r == ERR_NONE
              || dispatch.reject && dispatch.reason == track_ring_reason_r));
      a_start_prompt :
      assert (track_r != TRACK_LIVE || track_sent_r || track_handed_r || track_busy_r <= 3'd3);
      a_start_route :
      assert ((!pf_cmd_valid || job_start_valid && !dispatch_valid && pf_pass)
          && (!dispatch_valid || job_start_valid == i_dispatch_ready)
          && (!(dispatch_valid && u_dut.send_allow) || !pf_pass)
          && (!job_start_valid || pf_cmd_valid || dispatch_valid));
      a_one_update : assert ($countones(update_slot_r) <= 1);
      a_update_barrier : assert (update_barred == '0);
      a_update_drained :
      assert (!take_update || drained[u_dut.grant_queue] && update_slot_r == '0);
      a_start_walk :
      assert (!(job_start_valid && update_slot_r[job_start_slot] && !dispatch.reject)
          || start_walked_r[job_start_slot]);
      a_end_walk :
      assert (!(u_dut.done_valid && update_slot_r[u_dut.done.slot]
          && start_walked_r[u_dut.done.slot]) || end_walked_r[u_dut.done.slot]);
      a_mark :
      assert (!u_dut.o_table_bad_valid || u_dut.u_upd.state_r != UPD_IDLE_S
          && out_fail_r[u_dut.u_upd.slot_r] && end_walked_r[u_dut.u_upd.slot_r]
          && !marked_r[u_dut.u_upd.slot_r]
          && u_dut.o_table_bad_table == job_ctx[u_dut.u_upd.slot_r].table_id);
      a_mark_first :
      assert (!(u_dut.done_valid && update_slot_r[u_dut.done.slot]
          && start_walked_r[u_dut.done.slot] && out_fail_r[u_dut.done.slot])
          || marked_r[u_dut.done.slot]);
      a_pf_fields :
      assert (!(track_start && pf_cmd_valid) || pf_cmd.queue == track_queue_r
          && pf_cmd.tag == job_ctx[track_slot_r].tag
          && pf_cmd.table_id == job_ctx[track_slot_r].table_id
          && pf_cmd.list_addr == job_ctx[track_slot_r].indices_addr);
      a_pf_done :
      assert (!u_dut.pf_done_take || pushed_r[u_dut.pf_done_slot] && !done_r[u_dut.pf_done_slot]
          && u_dut.slot_pf_r[u_dut.pf_done_slot]);
      a_fields_held :
      assert (track_r != TRACK_LIVE || !track_sent_r || job_ctx[track_slot_r] == track_ctx_r
          && u_dut.slot_opcode[track_slot_r] == track_opcode_r
          && u_dut.slot_reject[track_slot_r] == track_reject_r
          && u_dut.slot_reason[track_slot_r] == track_reason_r);
      a_slot_held : assert (track_r != TRACK_LIVE || u_dut.slot_busy[track_slot_r]);
      a_no_reuse :
      assert (!(track_r == TRACK_LIVE && u_dut.take_job && u_dut.free_slot == track_slot_r));
      a_released : assert (!track_first_done_r || !u_dut.slot_busy[track_slot_r]);
      a_jobs_counted : assert (u_dut.jobs_r == slot_jobs);
      a_drain : assert ((u_dut.reset_done & drained) == u_dut.reset_done);
      a_stopped : assert ((stopped & u_dut.taken) == '0);
      a_work_kept :
      assert (!(u_dut.u_disp.disp_state_r == DISP_IDLE_S && u_dut.disp_req != '0
          && u_dut.slot_found) || u_dut.take_job || u_dut.take_cmd);
      h_order : assert (h_order_ok);
      h_pf :
      assert ((u_dut.pf_done_r & ~(pushed_r & ~done_r & u_dut.slot_pf_r)) == '0
          && (u_dut.u_disp.disp_state_r != DISP_SEND_S
              || u_dut.u_disp.pf_send_r == pf_pass
              && u_dut.u_disp.pf_cmd_r.queue == u_dut.u_disp.disp_queue_r
              && u_dut.u_disp.pf_cmd_r.tag == job_ctx[u_dut.u_disp.disp_slot_r].tag
              && u_dut.u_disp.pf_cmd_r.table_id == job_ctx[u_dut.u_disp.disp_slot_r].table_id
              && u_dut.u_disp.pf_cmd_r.list_addr
                 == job_ctx[u_dut.u_disp.disp_slot_r].indices_addr));
      h_stop :
      assert ((stop_r & ~pause_seen_r & ~u_dut.abort_pause_r & ~u_dut.resetting_r
          & ~resetting_seen_r) == '0 && (pause_seen_r & ~stop_r) == '0);
      h_listed : assert (listed_slots == pushed_r);
      h_slot : assert (slot_ok == '1 && done_ok == '1);
      h_upd : assert (upd_ok);
      h_ports : assert (ports_ok);
      h_track :
      assert (track_r != TRACK_LIVE || u_dut.u_slots.queue_r[track_slot_r] == track_queue_r
          && pushed_r[track_slot_r] == track_sent_r
          && (!track_handed_r || track_ring_reason_r == ERR_NONE && (track_sent_r
              || upd_state_walk && u_dut.u_upd.slot_r == track_slot_r))
          && (track_sent_r || track_handed_r || u_dut.u_disp.disp_state_r != DISP_IDLE_S
              && u_dut.u_disp.disp_slot_r == track_slot_r
              && u_dut.u_disp.disp_queue_r == track_queue_r
              && (u_dut.u_disp.disp_state_r != DISP_SEND_S
                  || u_dut.u_disp.dispatch_r.slot == track_slot_r)
              && u_dut.u_disp.disp_ring_reason_r == track_ring_reason_r
              && 32'(track_busy_r) == 32'(u_dut.u_disp.disp_state_r) - 1));
      h_disp :
      assert (u_dut.u_disp.disp_state_r == DISP_IDLE_S
          || u_dut.slot_busy[u_dut.u_disp.disp_slot_r]
          && !u_dut.slot_sent[u_dut.u_disp.disp_slot_r]
          && u_dut.u_slots.queue_r[u_dut.u_disp.disp_slot_r] == u_dut.u_disp.disp_queue_r
          && (u_dut.u_disp.disp_state_r != DISP_SEND_S
              || u_dut.u_disp.dispatch_r.slot == u_dut.u_disp.disp_slot_r
              && job_ctx[u_dut.u_disp.disp_slot_r].queue == u_dut.u_disp.disp_queue_r
              && u_dut.slot_reject[u_dut.u_disp.disp_slot_r] == u_dut.u_disp.dispatch_r.reject
              && u_dut.slot_reason[u_dut.u_disp.disp_slot_r] == u_dut.u_disp.dispatch_r.reason
              && (u_dut.u_disp.disp_ring_reason_r == ERR_NONE || u_dut.u_disp.dispatch_r.reject
                  && u_dut.u_disp.dispatch_r.reason == u_dut.u_disp.disp_ring_reason_r)));
      h_unsent :
      assert ($countones(u_dut.slot_busy & ~u_dut.slot_sent)
          <= ((u_dut.u_disp.disp_state_r == DISP_IDLE_S) ? 0 : 1) + (upd_state_walk ? 1 : 0)
          && (!upd_state_walk || !u_dut.slot_sent[u_dut.u_upd.slot_r]));
      h_lookup : assert (lookup_r == (u_dut.u_disp.disp_state_r == DISP_WAIT_S));
      h_cmd :
      assert (cmd_written_r == (u_dut.u_cmd.inv_state_r == INV_WRITTEN_S)
          && ($countones(u_dut.cmd_busy_r) == (u_dut.u_cmd.inv_state_r != '0))
          && (u_dut.u_cmd.inv_state_r == '0 || u_dut.cmd_busy_r[u_dut.u_cmd.inv_queue_r]));
    end
  end

  always_comb begin
    c_abort_sent : cover (i_rst_n && abort_valid && track_r == TRACK_LIVE
        && abort_slot == track_slot_r);
    c_reject_ring : cover (i_rst_n && track_start && track_ring_reason_r != ERR_NONE);
    c_pf_sent : cover (i_rst_n && track_start && pf_cmd_valid && !i_dispatch_ready);
    c_pf_done :
    cover (i_rst_n && u_dut.pf_done_take && track_r == TRACK_LIVE
        && u_dut.pf_done_slot == track_slot_r);
    c_released : cover (i_rst_n && track_first_done_r && stop_r[track_queue_r]);
    c_resumed : cover (i_rst_n && released != '0 && u_dut.disp_req != '0);
    c_reset_done : cover (i_rst_n && u_dut.reset_done != '0 && track_r == TRACK_DONE);
    c_update_sent : cover (i_rst_n && track_start && track_handed_r);
    c_update_done :
    cover (i_rst_n && u_dut.done_valid && end_walked_r[u_dut.done.slot]
        && update_slot_r[u_dut.done.slot] && marked_r[u_dut.done.slot]);
  end
`else
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge i_clk) reset_seen <= reset_seen || !i_rst_n;

  m_retire_order :
  assume property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      u_dut.job_retire |-> head_r != tail_r && u_dut.job_retire_slot == head_slot
      && done_r[head_slot] && !u_dut.cmd_retire
      && u_dut.retire_queue == job_ctx[u_dut.job_retire_slot].queue)
  else $error("nh_fv_disp: job retired out of order, before it was done or with another queue");

  m_cmd :
  assume property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      (u_dut.cmd_ready |-> u_dut.cmd_valid) and (u_dut.cmd_retire |-> cmd_written_r
      && u_dut.retire_queue == u_dut.cmd_queue))
  else $error("nh_fv_disp: command record taken or retired out of turn");

  // The cache takes no invalidate while one is in flight
  m_inv_one :
  assume property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen) !(inv_out_r && i_inv_ready))
  else $error("nh_fv_disp: invalidate ready while another is in flight");

  a_start_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      track_start |-> !track_sent_r)
  else $error("nh_fv_disp: job of slot %0d sent twice", track_slot_r);

  a_start_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      job_start_valid |-> u_dut.slot_busy[job_start_slot] && !u_dut.slot_sent[job_start_slot]
      && !pushed_r[job_start_slot])
  else $error("nh_fv_disp: job sent from slot %0d, which is free or sent already", job_start_slot);

  a_start_fields :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      track_start |-> job_ctx[track_slot_r].queue == track_queue_r && dispatch.slot == track_slot_r
      && u_dut.slot_reject[track_slot_r] == dispatch.reject
      && u_dut.slot_reason[track_slot_r] == dispatch.reason
      && (track_ring_reason_r == ERR_NONE
          || dispatch.reject && dispatch.reason == track_ring_reason_r))
  else $error("nh_fv_disp: job of slot %0d sent with fields other than its own", track_slot_r);

  // Four cycles of dispatch work at most: lookup, its answer, check, send.
  // An UPDATE that passed is handed to its start walk instead.
  a_start_prompt :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      track_take ##1 (!disp_stall [-> 4]) |-> track_start || track_handoff)
  else $error("nh_fv_disp: job of slot %0d not sent after four cycles of work", track_slot_r);

  a_start_route :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      (pf_cmd_valid |-> job_start_valid && !dispatch_valid && pf_pass)
      and (dispatch_valid |-> job_start_valid == i_dispatch_ready)
      and (dispatch_valid && u_dut.send_allow |-> !pf_pass)
      and (job_start_valid |-> pf_cmd_valid || dispatch_valid))
  else $error("nh_fv_disp: slot %0d started on the wrong path", job_start_slot);

  a_one_update :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen) $countones(
      update_slot_r
  ) <= 1)
  else $error("nh_fv_disp: two UPDATEs in flight");

  a_update_barrier :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen) update_barred == '0)
  else $error("nh_fv_disp: queue dispatched past its UPDATE before the UPDATE's record");

  a_update_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      take_update |-> drained[u_dut.grant_queue] && update_slot_r == '0)
  else $error("nh_fv_disp: UPDATE taken beside a job of its queue or another UPDATE");

  a_start_walk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      job_start_valid && update_slot_r[job_start_slot] && !dispatch.reject
      |-> start_walked_r[job_start_slot])
  else $error("nh_fv_disp: UPDATE of slot %0d sent before its start walk", job_start_slot);

  a_end_walk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      u_dut.done_valid && update_slot_r[u_dut.done.slot] && start_walked_r[u_dut.done.slot]
      |-> end_walked_r[u_dut.done.slot])
  else $error("nh_fv_disp: UPDATE of slot %0d done before its end walk", u_dut.done.slot);

  // A failed row write marks the UPDATE's table once, after the end walk and
  // before the done reaches the completion unit
  a_mark :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      u_dut.o_table_bad_valid |-> u_dut.u_upd.state_r != UPD_IDLE_S
      && out_fail_r[u_dut.u_upd.slot_r] && end_walked_r[u_dut.u_upd.slot_r]
      && !marked_r[u_dut.u_upd.slot_r]
      && u_dut.o_table_bad_table == job_ctx[u_dut.u_upd.slot_r].table_id)
  else $error("nh_fv_disp: table marked bad without a failed row write of its UPDATE");

  a_mark_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      u_dut.done_valid && update_slot_r[u_dut.done.slot] && start_walked_r[u_dut.done.slot]
      && out_fail_r[u_dut.done.slot] |-> marked_r[u_dut.done.slot])
  else $error("nh_fv_disp: UPDATE of slot %0d done before its table was marked", u_dut.done.slot);

  a_pf_fields :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      track_start && pf_cmd_valid |-> pf_cmd.queue == track_queue_r
      && pf_cmd.tag == job_ctx[track_slot_r].tag
      && pf_cmd.table_id == job_ctx[track_slot_r].table_id
      && pf_cmd.list_addr == job_ctx[track_slot_r].indices_addr)
  else $error("nh_fv_disp: PREFETCH of slot %0d handed off with other fields", track_slot_r);

  a_pf_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      u_dut.pf_done_take |-> pushed_r[u_dut.pf_done_slot] && !done_r[u_dut.pf_done_slot]
      && u_dut.slot_pf_r[u_dut.pf_done_slot])
  else $error("nh_fv_disp: PREFETCH done for slot %0d, which awaits none", u_dut.pf_done_slot);

  a_fields_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      track_r == TRACK_LIVE && track_sent_r |-> job_ctx[track_slot_r] == track_ctx_r
      && u_dut.slot_opcode[track_slot_r] == track_opcode_r
      && u_dut.slot_reject[track_slot_r] == track_reject_r
      && u_dut.slot_reason[track_slot_r] == track_reason_r)
  else $error("nh_fv_disp: record fields of slot %0d changed before it retired", track_slot_r);

  a_slot_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      track_r == TRACK_LIVE |-> u_dut.slot_busy[track_slot_r]
      && !(u_dut.take_job && u_dut.free_slot == track_slot_r))
  else $error("nh_fv_disp: slot %0d freed or taken again before its job retired", track_slot_r);

  a_released :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      track_retire |=> !u_dut.slot_busy[track_slot_r])
  else $error("nh_fv_disp: slot %0d still busy after its job retired", track_slot_r);

  a_jobs_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen) u_dut.jobs_r == slot_jobs)
  else $error("nh_fv_disp: per-queue job counts disagree with the busy slots");

  a_drain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      (u_dut.reset_done & drained) == u_dut.reset_done)
  else $error("nh_fv_disp: queue reset ended with jobs of the queue in flight");

  a_stopped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      (stopped & u_dut.taken) == '0)
  else $error("nh_fv_disp: job taken from a queue stopped by an abort or reset");

  a_work_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      u_dut.u_disp.disp_state_r == DISP_IDLE_S && u_dut.disp_req != '0 && u_dut.slot_found
      |-> u_dut.take_job || u_dut.take_cmd)
  else $error("nh_fv_disp: dispatch idle with a queue ready and a slot free");

`endif

endmodule
