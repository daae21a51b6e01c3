// Queue manager. Each of the eight rings keeps one fetched descriptor in a
// holding register (nh_qmgr_ring), and queues with one ready take turns in
// nh_qmgr_disp, which checks each job, gives it a job slot (nh_qmgr_slots) and
// sends it to nh_csr, rejected jobs too, so that they complete in order. A
// PREFETCH that passes goes to nh_pf and its slot is marked done here.
// Invalidate commands wait for their queue to drain and run in nh_qmgr_cmd.
// An UPDATE waits until its queue has drained and no other UPDATE is in
// flight, holds its queue until its record retires, and runs its walks in
// nh_qmgr_upd. This module keeps the per-queue counts, pause and reset, and
// nh_qmgr_err merges the error events.
module nh_qmgr
  import nh_pkg::*;
  import nh_qmgr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Control master, write channels (completion records)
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

    // Control master, read channels (descriptors, offsets, indices, weights)
    output logic                   o_m_ctrl_arvalid,
    input  logic                   i_m_ctrl_arready,
    output logic [  CTRL_ID_W-1:0] o_m_ctrl_arid,
    output logic [     ADDR_W-1:0] o_m_ctrl_araddr,
    output logic [            7:0] o_m_ctrl_arlen,
    output logic [            2:0] o_m_ctrl_arsize,
    output logic [            1:0] o_m_ctrl_arburst,
    input  logic                   i_m_ctrl_rvalid,
    output logic                   o_m_ctrl_rready,
    input  logic [  CTRL_ID_W-1:0] i_m_ctrl_rid,
    input  logic [CTRL_DATA_W-1:0] i_m_ctrl_rdata,
    input  logic [            1:0] i_m_ctrl_rresp,
    input  logic                   i_m_ctrl_rlast,

    // Queue registers
    input  queue_cfg_t    [NUM_QUEUES-1:0] i_queue_cfg,
    input  logic          [NUM_QUEUES-1:0] i_queue_abort,
    input  logic          [NUM_QUEUES-1:0] i_queue_reset,
    output queue_status_t [NUM_QUEUES-1:0] o_queue_status,
    output logic          [NUM_QUEUES-1:0] o_cpl_event,
    input  logic          [    WDOG_W-1:0] i_wdog_ctrl,

    // Table descriptor lookup
    output logic                     o_tdesc_req_valid,
    input  logic                     i_tdesc_req_ready,
    output logic       [TABLE_W-1:0] o_tdesc_req_table,
    input  logic                     i_tdesc_rsp_valid,
    input  tdesc_rsp_t               i_tdesc_rsp,

    // Job slots
    output job_ctx_t [NUM_JOB_SLOTS-1:0] o_job_ctx,
    output logic                         o_job_start_valid,
    output logic     [   JOB_SLOT_W-1:0] o_job_start_slot,

    // Dispatch and abort to nh_csr
    output logic                       o_dispatch_valid,
    input  logic                       i_dispatch_ready,
    output dispatch_t                  o_dispatch,
    output logic                       o_abort_valid,
    output logic      [JOB_SLOT_W-1:0] o_abort_slot,

    // Control reads of nh_csr
    input  logic         i_ctrl_rd_req_valid,
    output logic         o_ctrl_rd_req_ready,
    input  ctrl_rd_req_t i_ctrl_rd_req,
    output logic         o_ctrl_rd_rsp_valid,
    output ctrl_rd_rsp_t o_ctrl_rd_rsp,

    // PREFETCH hand-off, drops and list reads of nh_pf
    output logic                          o_pf_cmd_valid,
    output pf_cmd_t                       o_pf_cmd,
    output logic         [NUM_QUEUES-1:0] o_pf_drop_queue,
    input  logic         [NUM_QUEUES-1:0] i_ways_write,
    input  logic                          i_commit_valid,
    input  logic         [   TABLE_W-1:0] i_commit_table,
    input  logic                          i_list_req_valid,
    output logic                          o_list_req_ready,
    input  ctrl_rd_req_t                  i_list_req,
    output logic                          o_list_rsp_valid,
    output ctrl_rd_rsp_t                  o_list_rsp,

    // Job outcome
    input job_end_t  [NUM_JOB_SLOTS-1:0]              i_csr_job_end,
    input logic      [NUM_JOB_SLOTS-1:0][COUNT_W-1:0] i_agen_skipped,
    input fin_job_t  [NUM_JOB_SLOTS-1:0]              i_fin_job,
    input logic                                       i_job_done_valid,
    input job_done_t                                  i_job_done,

    // Cache invalidate
    output logic     o_inv_valid,
    input  logic     i_inv_ready,
    output inv_req_t o_inv,
    input  logic     i_inv_done,

    // Trained table marked bad after a failed row write
    output logic               o_table_bad_valid,
    output logic [TABLE_W-1:0] o_table_bad_table,

    // Error events
    output logic       o_err_valid,
    input  logic       i_err_ready,
    output err_event_t o_err_event
);

  localparam int SETTLE_CYCLES = 2;

  // Queue state
  logic        [   NUM_QUEUES-1:0][       JOBS_W-1:0] jobs_r;
  logic        [   NUM_QUEUES-1:0]                    cmd_busy_r;
  logic        [   NUM_QUEUES-1:0]                    abort_pause_r;
  logic        [   NUM_QUEUES-1:0]                    resetting_r;
  logic        [   NUM_QUEUES-1:0][SETTLE_CYCLES-1:0] settle_r;
  logic        [   NUM_QUEUES-1:0]                    settling;
  logic        [   NUM_QUEUES-1:0]                    pause_eff;
  logic        [   NUM_QUEUES-1:0]                    reset_done;
  logic        [   NUM_QUEUES-1:0]                    abort_req;
  logic        [   NUM_QUEUES-1:0]                    taken;
  logic        [   NUM_QUEUES-1:0]                    retired;
  logic        [   NUM_QUEUES-1:0][       JOBS_W-1:0] in_flight;

  // Rings
  hold_state_e [   NUM_QUEUES-1:0]                    hold_state;
  job_desc_t   [   NUM_QUEUES-1:0]                    hold_desc;
  err_reason_e [   NUM_QUEUES-1:0]                    hold_reason;
  logic        [   NUM_QUEUES-1:0][   RING_PTR_W-1:0] ring_head;
  logic        [   NUM_QUEUES-1:0][   RING_PTR_W-1:0] cpl_tail;
  logic                                               fetch_valid;
  logic                                               fetch_ready;
  logic        [      QUEUE_W-1:0]                    fetch_queue;
  logic        [       ADDR_W-1:0]                    fetch_addr;
  logic                                               beat_valid;
  logic                                               beat_second;
  logic        [  CTRL_DATA_W-1:0]                    beat_data;
  logic        [      QUEUE_W-1:0]                    beat_queue;
  logic                                               fetch_end;
  err_reason_e                                        fetch_reason;

  // Dispatch and job slots
  logic        [   NUM_QUEUES-1:0]                    hold_is_cmd;
  logic        [   NUM_QUEUES-1:0][ WRR_WEIGHT_W-1:0] queue_weight;
  logic        [   NUM_QUEUES-1:0][   CACHE_WAYS-1:0] queue_ways;
  logic        [   NUM_QUEUES-1:0]                    disp_req;
  logic                                               take_job;
  logic                                               take_cmd;
  logic        [      QUEUE_W-1:0]                    grant_queue;
  logic                                               slot_found;
  logic        [   JOB_SLOT_W-1:0]                    free_slot;
  logic        [NUM_JOB_SLOTS-1:0]                    slot_busy;
  logic        [NUM_JOB_SLOTS-1:0]                    slot_sent;
  logic        [NUM_JOB_SLOTS-1:0][              3:0] slot_opcode;
  logic        [NUM_JOB_SLOTS-1:0]                    slot_reject;
  err_reason_e [NUM_JOB_SLOTS-1:0]                    slot_reason;
  logic                                               slot_abort_valid;
  logic        [   JOB_SLOT_W-1:0]                    slot_abort;

  // PREFETCH slots, which nh_csr, nh_fin and nh_out never see
  logic        [NUM_JOB_SLOTS-1:0]                    slot_pf_r;
  logic        [NUM_JOB_SLOTS-1:0]                    pf_done_r;
  logic                                               pf_done_found;
  logic        [   JOB_SLOT_W-1:0]                    pf_done_slot;
  logic        [NUM_JOB_SLOTS-1:0]                    pf_done_onehot;
  logic                                               pf_done_take;
  logic                                               done_valid;
  job_done_t                                          done;

  // UPDATE walks and the ports they share
  logic        [   NUM_QUEUES-1:0]                    hold_is_update;
  logic        [   NUM_QUEUES-1:0]                    update_r;
  logic                                               send_req;
  logic                                               send_allow;
  logic                                               disp_dispatch_valid;
  dispatch_t                                          disp_dispatch;
  logic                                               disp_job_start_valid;
  logic        [   JOB_SLOT_W-1:0]                    disp_job_start_slot;
  logic                                               upd_start_valid;
  upd_start_t                                         upd_start;
  logic                                               cmd_inv_valid;
  logic                                               cmd_inv_ready;
  inv_req_t                                           cmd_inv;
  logic                                               cmd_inv_done;
  job_end_t    [NUM_JOB_SLOTS-1:0]                    cpl_job_end;
  logic        [NUM_JOB_SLOTS-1:0][      COUNT_W-1:0] cpl_skipped;
  fin_job_t    [NUM_JOB_SLOTS-1:0]                    cpl_fin_job;

  // Commands and completion
  logic                                               cmd_idle;
  logic                                               cmd_valid;
  logic                                               cmd_ready;
  logic        [      QUEUE_W-1:0]                    cmd_queue;
  logic        [              3:0]                    cmd_opcode;
  logic        [    JOB_TAG_W-1:0]                    cmd_tag;
  logic                                               job_retire;
  logic        [   JOB_SLOT_W-1:0]                    job_retire_slot;
  logic                                               cmd_retire;
  logic        [      QUEUE_W-1:0]                    retire_queue;

  // Error events
  logic                                               reject_valid;
  err_event_t                                         reject_event;
  logic                                               cpl_err_valid;
  logic                                               cpl_err_ready;
  err_event_t                                         cpl_err_event;
  logic                                               late_rd;
  logic                                               late_wr;
  logic                                               late_rd_hold;
  logic                                               late_wr_hold;
  logic                                               reject_ready;

  // Queue conditions
  //
  // An abort pauses the queue here at once, because the PAUSE bit belongs to
  // nh_regs, which is expected to set it along with the abort. The internal
  // pause hands over as soon as PAUSE reads 1 (or the queue is reset), so
  // software resumes the queue by clearing PAUSE. Until nh_regs shows PAUSE the
  // queue stays paused.
  always_comb begin
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      queue_weight[queue] = i_queue_cfg[queue].weight;
      queue_ways[queue] = i_queue_cfg[queue].cache_ways;
      pause_eff[queue] = i_queue_cfg[queue].pause || abort_pause_r[queue];
      settling[queue] = settle_r[queue] != '0;
      in_flight[queue] = jobs_r[queue] + JOBS_W'(cmd_busy_r[queue]);
      hold_is_cmd[queue] = hold_reason[queue] == ERR_NONE
          && (hold_desc[queue].opcode == OP_INV_RANGE || hold_desc[queue].opcode == OP_INV_ALL);
      hold_is_update[queue] = hold_reason[queue] == ERR_NONE
          && hold_desc[queue].opcode == OP_UPDATE;
      reset_done[queue] = resetting_r[queue] && !i_queue_reset[queue] && jobs_r[queue] == '0
          && !cmd_busy_r[queue] && hold_state[queue] != HOLD_FETCHING;
      disp_req[queue] = hold_state[queue] == HOLD_FULL && i_queue_cfg[queue].enable
          && !pause_eff[queue] && !resetting_r[queue] && !cmd_busy_r[queue] && !update_r[queue]
          && (!hold_is_cmd[queue] || (jobs_r[queue] == '0 && cmd_idle))
          && (!hold_is_update[queue] || (jobs_r[queue] == '0 && update_r == '0));
    end
  end

  // Kept apart from the requests above, which feed the dispatch arbiter that
  // these decode. In one block the simulator sees a combinational loop.
  always_comb begin
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      taken[queue]   = (take_job || take_cmd) && int'(grant_queue) == queue;
      retired[queue] = (job_retire || cmd_retire) && int'(retire_queue) == queue;
    end
  end

  // Ring fetch
  nh_qmgr_ring u_ring (
      .i_clk,
      .i_rst_n,
      .i_queue_cfg,
      .i_pause       (pause_eff),
      .i_resetting   (resetting_r),
      .i_settling    (settling),
      .i_reset_done  (reset_done),
      .i_cpl_tail    (cpl_tail),
      .i_taken       (taken),
      .i_retired     (retired),
      .o_fetch_valid (fetch_valid),
      .i_fetch_ready (fetch_ready),
      .o_fetch_queue (fetch_queue),
      .o_fetch_addr  (fetch_addr),
      .i_beat_valid  (beat_valid),
      .i_beat_second (beat_second),
      .i_beat_data   (beat_data),
      .i_fetch_end   (fetch_end),
      .i_fetch_reason(fetch_reason),
      .i_beat_queue  (beat_queue),
      .o_hold_state  (hold_state),
      .o_hold_desc   (hold_desc),
      .o_hold_reason (hold_reason),
      .o_ring_head   (ring_head)
  );

  // Control reads
  nh_qmgr_rd #(
      .LIST_READS(1'b1)
  ) u_rd (
      .i_clk,
      .i_rst_n,
      .o_m_ctrl_arvalid,
      .i_m_ctrl_arready,
      .o_m_ctrl_arid,
      .o_m_ctrl_araddr,
      .o_m_ctrl_arlen,
      .o_m_ctrl_arsize,
      .o_m_ctrl_arburst,
      .i_m_ctrl_rvalid,
      .o_m_ctrl_rready,
      .i_m_ctrl_rid,
      .i_m_ctrl_rdata,
      .i_m_ctrl_rresp,
      .i_m_ctrl_rlast,
      .i_wdog_ctrl,
      .i_ctrl_rd_req_valid,
      .o_ctrl_rd_req_ready,
      .i_ctrl_rd_req,
      .o_ctrl_rd_rsp_valid,
      .o_ctrl_rd_rsp,
      .i_list_req_valid,
      .o_list_req_ready,
      .i_list_req,
      .o_list_rsp_valid,
      .o_list_rsp,
      .i_fetch_valid      (fetch_valid),
      .o_fetch_ready      (fetch_ready),
      .i_fetch_queue      (fetch_queue),
      .i_fetch_addr       (fetch_addr),
      .o_fetch_beat_valid (beat_valid),
      .o_fetch_beat_second(beat_second),
      .o_fetch_beat_data  (beat_data),
      .o_fetch_end        (fetch_end),
      .o_fetch_reason     (fetch_reason),
      .o_fetch_queue      (beat_queue),
      .o_late             (late_rd),
      .i_late_hold        (late_rd_hold)
  );

  // Dispatch and checks
  nh_qmgr_disp u_disp (
      .i_clk,
      .i_rst_n,
      .i_disp_req       (disp_req),
      .i_weight         (queue_weight),
      .i_hold_desc      (hold_desc),
      .i_hold_reason    (hold_reason),
      .i_hold_is_cmd    (hold_is_cmd),
      .i_cache_ways     (queue_ways),
      .i_abort_req      (abort_req),
      .i_ways_write,
      .i_commit_valid,
      .i_commit_table,
      .i_slot_found     (slot_found),
      .i_free_slot      (free_slot),
      .o_take_job       (take_job),
      .o_take_cmd       (take_cmd),
      .o_grant_queue    (grant_queue),
      .o_tdesc_req_valid,
      .i_tdesc_req_ready,
      .o_tdesc_req_table,
      .i_tdesc_rsp_valid,
      .i_tdesc_rsp,
      .o_send_req       (send_req),
      .i_send_allow     (send_allow),
      .o_dispatch_valid (disp_dispatch_valid),
      .i_dispatch_ready,
      .o_dispatch       (disp_dispatch),
      .o_job_start_valid(disp_job_start_valid),
      .o_job_start_slot (disp_job_start_slot),
      .o_job_ctx,
      .o_slot_opcode    (slot_opcode),
      .o_slot_reject    (slot_reject),
      .o_slot_reason    (slot_reason),
      .o_pf_cmd_valid,
      .o_pf_cmd,
      .o_upd_start_valid(upd_start_valid),
      .o_upd_start      (upd_start),
      .o_reject_valid   (reject_valid),
      .i_reject_ready   (reject_ready),
      .o_reject_event   (reject_event)
  );

  // Job slots and aborts. Aborts go to every job of the queue still in
  // nh_csr, once it was sent there.
  assign abort_req = i_queue_abort | i_queue_reset;

  nh_qmgr_slots u_slots (
      .i_clk,
      .i_rst_n,
      .o_free_found (slot_found),
      .o_free_slot  (free_slot),
      .i_alloc      (take_job),
      .i_alloc_queue(grant_queue),
      .i_sent       (o_job_start_valid),
      .i_sent_slot  (o_job_start_slot),
      .i_retire     (job_retire),
      .i_retire_slot(job_retire_slot),
      .i_abort_req  (abort_req),
      .o_abort_valid(slot_abort_valid),
      .o_abort_slot (slot_abort),
      .o_busy       (slot_busy),
      .o_sent       (slot_sent)
  );

  // Invalidate commands
  nh_qmgr_cmd u_cmd (
      .i_clk,
      .i_rst_n,
      .i_take_cmd   (take_cmd),
      .i_grant_queue(grant_queue),
      .i_hold_desc  (hold_desc),
      .o_idle       (cmd_idle),
      .o_inv_valid  (cmd_inv_valid),
      .i_inv_ready  (cmd_inv_ready),
      .o_inv        (cmd_inv),
      .i_inv_done   (cmd_inv_done),
      .o_cmd_valid  (cmd_valid),
      .i_cmd_ready  (cmd_ready),
      .o_cmd_queue  (cmd_queue),
      .o_cmd_opcode (cmd_opcode),
      .o_cmd_tag    (cmd_tag),
      .i_cmd_retire (cmd_retire)
  );

  // UPDATE walks
  nh_qmgr_upd u_upd (
      .i_clk,
      .i_rst_n,
      .i_start_valid         (upd_start_valid),
      .i_start               (upd_start),
      .i_job_ctx             (o_job_ctx),
      .i_disp_send_req       (send_req),
      .o_disp_send_allow     (send_allow),
      .i_disp_dispatch_valid (disp_dispatch_valid),
      .i_disp_dispatch       (disp_dispatch),
      .i_disp_job_start_valid(disp_job_start_valid),
      .i_disp_job_start_slot (disp_job_start_slot),
      .o_dispatch_valid,
      .i_dispatch_ready,
      .o_dispatch,
      .o_job_start_valid,
      .o_job_start_slot,
      .i_cmd_inv_valid       (cmd_inv_valid),
      .o_cmd_inv_ready       (cmd_inv_ready),
      .i_cmd_inv             (cmd_inv),
      .o_cmd_inv_done        (cmd_inv_done),
      .o_inv_valid,
      .i_inv_ready,
      .o_inv,
      .i_inv_done,
      .i_job_done_valid,
      .i_job_done,
      .i_pf_done_found       (pf_done_found),
      .i_pf_done_slot        (pf_done_slot),
      .o_pf_done_take        (pf_done_take),
      .o_done_valid          (done_valid),
      .o_done                (done),
      .o_table_bad_valid,
      .o_table_bad_table
  );

  // Completion records
  nh_qmgr_cpl u_cpl (
      .i_clk,
      .i_rst_n,
      .o_m_ctrl_awvalid,
      .i_m_ctrl_awready,
      .o_m_ctrl_awid,
      .o_m_ctrl_awaddr,
      .o_m_ctrl_awlen,
      .o_m_ctrl_awsize,
      .o_m_ctrl_awburst,
      .o_m_ctrl_wvalid,
      .i_m_ctrl_wready,
      .o_m_ctrl_wdata,
      .o_m_ctrl_wstrb,
      .o_m_ctrl_wlast,
      .i_m_ctrl_bvalid,
      .o_m_ctrl_bready,
      .i_m_ctrl_bid,
      .i_m_ctrl_bresp,
      .i_wdog_ctrl,
      .i_queue_cfg,
      .i_push_valid     (o_job_start_valid),
      .i_push_slot      (o_job_start_slot),
      .i_job_ctx        (o_job_ctx),
      .i_slot_opcode    (slot_opcode),
      .i_slot_reject    (slot_reject),
      .i_slot_reason    (slot_reason),
      .i_csr_job_end    (cpl_job_end),
      .i_agen_skipped   (cpl_skipped),
      .i_fin_job        (cpl_fin_job),
      .i_job_done_valid (done_valid),
      .i_job_done       (done),
      .i_cmd_valid      (cmd_valid),
      .o_cmd_ready      (cmd_ready),
      .i_cmd_queue      (cmd_queue),
      .i_cmd_opcode     (cmd_opcode),
      .i_cmd_tag        (cmd_tag),
      .o_job_retire     (job_retire),
      .o_job_retire_slot(job_retire_slot),
      .o_cmd_retire     (cmd_retire),
      .o_retire_queue   (retire_queue),
      .i_queue_clear    (reset_done),
      .o_cpl_tail       (cpl_tail),
      .o_cpl_event,
      .o_err_valid      (cpl_err_valid),
      .i_err_ready      (cpl_err_ready),
      .o_err_event      (cpl_err_event),
      .o_late           (late_wr),
      .i_late_hold      (late_wr_hold)
  );

  // PREFETCH slots
  //
  // A PREFETCH that passed has no job in nh_csr, so its slot takes no abort,
  // its record fields read as zero and its done is made here. The done waits
  // for a cycle in which nh_out reports none, at least one cycle after the
  // slot was pushed, so nh_qmgr_cpl sees it after the push.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_pf_r <= '0;
      pf_done_r <= '0;
    end else begin
      if (o_job_start_valid) begin
        slot_pf_r[o_job_start_slot] <= o_pf_cmd_valid;
      end
      if (o_pf_cmd_valid) begin
        pf_done_r[o_job_start_slot] <= 1'b1;
      end
      if (pf_done_take) begin
        pf_done_r[pf_done_slot] <= 1'b0;
      end
    end
  end

  nh_find_first #(
      .N(NUM_JOB_SLOTS)
  ) u_pf_done (
      .i_vec   (pf_done_r),
      .o_found (pf_done_found),
      .o_idx   (pf_done_slot),
      .o_onehot(pf_done_onehot)
  );

  always_comb begin
    for (int slot = 0; slot < NUM_JOB_SLOTS; slot++) begin
      cpl_job_end[slot] = i_csr_job_end[slot];
      cpl_skipped[slot] = i_agen_skipped[slot];
      cpl_fin_job[slot] = i_fin_job[slot];
      if (slot_pf_r[slot]) begin
        cpl_job_end[slot] = '0;
        cpl_job_end[slot].status = STATUS_OK;
        cpl_job_end[slot].reason = ERR_NONE;
        cpl_skipped[slot] = '0;
        cpl_fin_job[slot] = '0;
        cpl_fin_job[slot].first_reason = ERR_NONE;
      end
    end
  end

  assign o_abort_valid = slot_abort_valid && !slot_pf_r[slot_abort];
  assign o_abort_slot = slot_abort;

  // An abort or reset drops the queue's PREFETCH commands in nh_pf in the
  // same cycle it reaches the job slots
  assign o_pf_drop_queue = abort_req;

  // Per-queue state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      jobs_r        <= '0;
      cmd_busy_r    <= '0;
      abort_pause_r <= '0;
      resetting_r   <= '0;
      settle_r      <= '0;
      update_r      <= '0;
    end else begin
      for (int queue = 0; queue < NUM_QUEUES; queue++) begin
        settle_r[queue] <= settle_r[queue] >> 1;

        // Jobs and commands in flight
        jobs_r[queue] <= jobs_r[queue] + JOBS_W'(taken[queue] && take_job)
            - JOBS_W'(retired[queue] && job_retire);
        if (taken[queue] && take_cmd) begin
          cmd_busy_r[queue] <= 1'b1;
        end else if (cmd_retire && int'(retire_queue) == queue) begin
          cmd_busy_r[queue] <= 1'b0;
        end

        // An UPDATE is its queue's only job from its take to its retirement
        if (taken[queue] && take_job && hold_is_update[queue]) begin
          update_r[queue] <= 1'b1;
        end else if (retired[queue] && job_retire) begin
          update_r[queue] <= 1'b0;
        end

        // Abort pause and queue reset
        if (abort_req[queue]) begin
          abort_pause_r[queue] <= 1'b1;
        end else if (i_queue_cfg[queue].pause) begin
          abort_pause_r[queue] <= 1'b0;
        end
        if (i_queue_reset[queue]) begin
          resetting_r[queue] <= 1'b1;
        end

        // Reset ends once the queue has drained. nh_regs clears RING_TAIL and
        // CPL_HEAD when RESETTING falls, so fetching waits a few cycles for it.
        if (reset_done[queue]) begin
          abort_pause_r[queue] <= 1'b0;
          resetting_r[queue]   <= 1'b0;
          settle_r[queue]      <= '1;
        end
      end
    end
  end

  // Error events
  nh_qmgr_err u_err (
      .i_clk,
      .i_rst_n,
      .i_reject_valid(reject_valid),
      .o_reject_ready(reject_ready),
      .i_reject_event(reject_event),
      .i_cpl_valid   (cpl_err_valid),
      .o_cpl_ready   (cpl_err_ready),
      .i_cpl_event   (cpl_err_event),
      .i_late_rd     (late_rd),
      .i_late_wr     (late_wr),
      .o_late_rd_hold(late_rd_hold),
      .o_late_wr_hold(late_wr_hold),
      .o_err_valid,
      .i_err_ready,
      .o_err_event
  );

  // Queue status. A queue is busy while it has work in flight or a descriptor
  // fetched or on its way.
  always_comb begin
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      o_queue_status[queue].ring_head = ring_head[queue];
      o_queue_status[queue].cpl_tail = cpl_tail[queue];
      o_queue_status[queue].jobs_in_flight = in_flight[queue];
      o_queue_status[queue].paused = pause_eff[queue] && in_flight[queue] == '0;
      o_queue_status[queue].resetting = resetting_r[queue];
      o_queue_status[queue].busy = in_flight[queue] != '0 || hold_state[queue] != HOLD_EMPTY;
    end
  end

  logic unused_pf;
  assign unused_pf = ^pf_done_onehot;

`ifndef SYNTHESIS
  // A simulator may see a clock edge before reset is applied, so the checks
  // start with the first reset edge
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge i_clk) reset_seen <= reset_seen || !i_rst_n;

  a_job_done_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      i_job_done_valid |-> slot_busy[i_job_done.slot] && slot_sent[i_job_done.slot])
  else $error("nh_qmgr: job done for slot %0d, which holds no dispatched job", i_job_done.slot);

  a_slots_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen) $countones(
      slot_busy
  ) == 32'(jobs_r[0]) + 32'(jobs_r[1]) + 32'(jobs_r[2]) + 32'(jobs_r[3]) + 32'(jobs_r[4]) +
      32'(jobs_r[5]) + 32'(jobs_r[6]) + 32'(jobs_r[7]))
  else $error("nh_qmgr: busy job slots and per-queue job counts disagree");

  a_job_done_not_pf :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      i_job_done_valid |-> !slot_pf_r[i_job_done.slot])
  else $error("nh_qmgr: job done from nh_out for PREFETCH slot %0d", i_job_done.slot);

  a_pf_done_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      pf_done_take |-> slot_busy[pf_done_slot] && slot_sent[pf_done_slot] && slot_pf_r[pf_done_slot])
  else $error("nh_qmgr: PREFETCH done for slot %0d, which holds no PREFETCH", pf_done_slot);

  a_pf_no_abort :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      o_abort_valid |-> !slot_pf_r[o_abort_slot])
  else $error("nh_qmgr: abort sent to nh_csr for a PREFETCH slot");

  a_pf_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      o_pf_cmd_valid |-> o_job_start_valid && !pf_done_r[o_job_start_slot])
  else $error("nh_qmgr: PREFETCH handed off outside a job start");

  a_one_cmd :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen) $countones(
      cmd_busy_r
  ) <= 1)
  else $error("nh_qmgr: two invalidate commands at once");

  for (genvar queue = 0; queue < NUM_QUEUES; queue++) begin : g_queue_checks
    a_cmd_alone :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
        !(cmd_busy_r[queue] && jobs_r[queue] != '0))
    else $error("nh_qmgr: invalidate command of queue %0d beside its jobs", queue);
  end

  a_one_update :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen) $onehot0(update_r))
  else $error("nh_qmgr: two UPDATEs in flight");

  for (genvar queue = 0; queue < NUM_QUEUES; queue++) begin : g_update_checks
    a_update_alone :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
        update_r[queue] |-> jobs_r[queue] == JOBS_W'(1) && !cmd_busy_r[queue])
    else $error("nh_qmgr: UPDATE of queue %0d beside another job or command", queue);

    a_update_holds_queue :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
        update_r[queue] |-> !taken[queue])
    else $error("nh_qmgr: queue %0d dispatched past its UPDATE in flight", queue);
  end

  a_no_valid_in_reset :
  assert property (@(posedge i_clk) !i_rst_n && reset_seen |=> !o_dispatch_valid && !o_tdesc_req_valid
      && !o_inv_valid && !o_abort_valid && !o_err_valid && !o_job_start_valid && !o_table_bad_valid
      && !o_ctrl_rd_req_ready && !o_pf_cmd_valid && !o_list_req_ready && !o_list_rsp_valid)
  else $error("nh_qmgr: valid or ready high in reset");
`endif

endmodule
