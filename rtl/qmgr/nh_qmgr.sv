// Queue manager. Each of the eight rings keeps one fetched descriptor in a
// holding register; queues with a descriptor ready are served by weighted
// round-robin, and a job is checked against its fields and its table, given a
// job slot and sent to nh_csr (rejected jobs too, so that they complete in
// order). Invalidate commands wait for their queue to drain and complete
// without a job slot. The control master and the completion records live in
// nh_qmgr_rd and nh_qmgr_cpl.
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

    // Error events
    output logic       o_err_valid,
    input  logic       i_err_ready,
    output err_event_t o_err_event
);

  localparam int LATE_COUNT_W = 4;
  localparam int LATE_HOLD = 8;
  localparam int SETTLE_CYCLES = 2;
  localparam int OUT_ROW_W = DIM_W + 2;
  localparam int CPL_SIZE_W = RING_PTR_W + RING_SIZE_W + 1;

  // Rings
  hold_state_e [   NUM_QUEUES-1:0]                    hold_state_r;
  job_desc_t   [   NUM_QUEUES-1:0]                    hold_desc_r;
  err_reason_e [   NUM_QUEUES-1:0]                    hold_reason_r;
  logic        [   NUM_QUEUES-1:0][   RING_PTR_W-1:0] ring_head_r;
  logic        [   NUM_QUEUES-1:0][    PROMISE_W-1:0] promised_r;
  logic        [   NUM_QUEUES-1:0][       JOBS_W-1:0] jobs_r;
  logic        [   NUM_QUEUES-1:0]                    cmd_busy_r;
  logic        [   NUM_QUEUES-1:0]                    abort_pause_r;
  logic        [   NUM_QUEUES-1:0]                    resetting_r;
  logic        [   NUM_QUEUES-1:0][SETTLE_CYCLES-1:0] settle_r;
  logic        [   NUM_QUEUES-1:0]                    fetch_ok_r;
  logic        [   NUM_QUEUES-1:0]                    fetch_ok_nxt;
  logic        [   NUM_QUEUES-1:0][     RING_PTR_W:0] cpl_used;
  logic        [   NUM_QUEUES-1:0][   CPL_SIZE_W-1:0] cpl_size;
  logic        [   NUM_QUEUES-1:0]                    pause_eff;
  logic        [   NUM_QUEUES-1:0]                    reset_done;
  logic        [   NUM_QUEUES-1:0]                    fetched;
  logic        [   NUM_QUEUES-1:0]                    taken;
  logic        [   NUM_QUEUES-1:0]                    retired;
  logic        [   NUM_QUEUES-1:0][   RING_PTR_W-1:0] cpl_tail;
  logic        [   NUM_QUEUES-1:0][       JOBS_W-1:0] in_flight;

  // Descriptor fetch
  logic        [   NUM_QUEUES-1:0]                    fetch_req;
  logic        [   NUM_QUEUES-1:0]                    fetch_grant;
  logic        [      QUEUE_W-1:0]                    fetch_grant_idx;
  logic                                               fetch_any;
  logic                                               fetch_load;
  logic                                               fetch_valid_r;
  logic        [      QUEUE_W-1:0]                    fetch_queue_r;
  logic        [       ADDR_W-1:0]                    fetch_addr_r;
  logic                                               fetch_ready;
  logic        [   RING_PTR_W-1:0]                    fetch_mask;
  logic                                               beat_valid;
  logic        [      QUEUE_W-1:0]                    fetch_queue;
  logic                                               beat_second;
  logic        [  CTRL_DATA_W-1:0]                    beat_data;
  logic                                               fetch_end;
  err_reason_e                                        fetch_reason;
  logic                                               late_rd;
  logic                                               late_wr;

  // Dispatch
  logic        [   NUM_QUEUES-1:0]                    hold_is_cmd;
  logic        [   NUM_QUEUES-1:0][ WRR_WEIGHT_W-1:0] queue_weight;
  logic        [   NUM_QUEUES-1:0]                    disp_req;
  logic        [   NUM_QUEUES-1:0]                    disp_grant;
  logic        [      QUEUE_W-1:0]                    grant_queue;
  logic                                               disp_any;
  logic                                               take;
  logic                                               take_job;
  logic                                               take_cmd;
  logic                                               slot_found;
  logic        [   JOB_SLOT_W-1:0]                    free_slot;
  logic        [NUM_JOB_SLOTS-1:0]                    free_onehot;
  disp_state_e                                        disp_state_r;
  logic        [      QUEUE_W-1:0]                    disp_queue_r;
  logic        [   JOB_SLOT_W-1:0]                    disp_slot_r;
  job_desc_t                                          disp_desc_r;
  err_reason_e                                        disp_ring_reason_r;
  tdesc_rsp_t                                         tdesc_rsp_r;
  logic                                               field_bad_r;
  logic                                               no_weights_r;
  logic        [        BAG_W-1:0]                    last_bag;
  logic        [              2:0]                    elem_mask;
  logic        [             31:0]                    row_span_lo_r;
  logic        [             31:0]                    row_span_hi_r;
  logic        [       ADDR_W+1:0]                    last_row_start_r;
  logic        [    OUT_ROW_W-1:0]                    out_row_bytes;
  logic                                               size_bad;
  logic                                               check_reject;
  err_reason_e                                        check_reason;
  dispatch_t                                          dispatch_r;
  logic                                               dispatched;

  // Job slots
  logic        [NUM_JOB_SLOTS-1:0]                    slot_busy_r;
  logic        [NUM_JOB_SLOTS-1:0]                    slot_sent_r;
  logic        [NUM_JOB_SLOTS-1:0][      QUEUE_W-1:0] slot_queue_r;
  job_ctx_t    [NUM_JOB_SLOTS-1:0]                    ctx_r;
  logic        [NUM_JOB_SLOTS-1:0][              3:0] slot_opcode_r;
  logic        [NUM_JOB_SLOTS-1:0]                    slot_reject_r;
  err_reason_e [NUM_JOB_SLOTS-1:0]                    slot_reason_r;
  logic                                               job_retire;
  logic        [   JOB_SLOT_W-1:0]                    job_retire_slot;
  logic                                               cmd_retire;
  logic        [      QUEUE_W-1:0]                    retire_queue;

  // Abort
  logic        [   NUM_QUEUES-1:0]                    abort_req;
  logic        [NUM_JOB_SLOTS-1:0]                    abort_pend_r;
  logic        [NUM_JOB_SLOTS-1:0]                    abort_hit;
  logic        [NUM_JOB_SLOTS-1:0]                    slot_retiring;
  logic        [NUM_JOB_SLOTS-1:0]                    abort_ready;
  logic                                               abort_found;
  logic        [   JOB_SLOT_W-1:0]                    abort_pick;
  logic        [NUM_JOB_SLOTS-1:0]                    abort_onehot;
  logic                                               abort_valid_r;
  logic        [   JOB_SLOT_W-1:0]                    abort_slot_r;

  // Invalidate
  inv_state_e                                         inv_state_r;
  logic        [      QUEUE_W-1:0]                    inv_queue_r;
  logic        [              3:0]                    inv_opcode_r;
  logic        [    JOB_TAG_W-1:0]                    inv_tag_r;
  logic        [       ADDR_W-1:0]                    inv_end_r;
  logic        [  SECTOR_ADDR_W:0]                    inv_limit;
  inv_req_t                                           inv_r;
  logic                                               cmd_ready;

  // Error events
  logic                                               reject_pend_r;
  err_event_t                                         reject_event_r;
  logic                                               cpl_err_valid;
  logic                                               cpl_err_ready;
  err_event_t                                         cpl_err_event;
  logic        [ LATE_COUNT_W-1:0]                    late_rd_r;
  logic        [ LATE_COUNT_W-1:0]                    late_wr_r;
  logic                                               late_rd_hold_r;
  logic                                               late_wr_hold_r;
  logic                                               err_load;
  logic                                               err_pick_reject;
  logic                                               err_pick_cpl;
  logic                                               err_pick_late_rd;
  logic                                               err_pick_late_wr;
  logic                                               err_valid_r;
  err_event_t                                         err_event_r;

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
      pause_eff[queue] = i_queue_cfg[queue].pause || abort_pause_r[queue];
      in_flight[queue] = jobs_r[queue] + JOBS_W'(cmd_busy_r[queue]);
      hold_is_cmd[queue] = hold_reason_r[queue] == ERR_NONE
          && (hold_desc_r[queue].opcode == OP_INV_RANGE || hold_desc_r[queue].opcode == OP_INV_ALL);
      reset_done[queue] = resetting_r[queue] && !i_queue_reset[queue] && jobs_r[queue] == '0
          && !cmd_busy_r[queue] && hold_state_r[queue] != HOLD_FETCHING;
      fetch_req[queue] = fetch_ok_r[queue] && hold_state_r[queue] == HOLD_EMPTY
          && !resetting_r[queue];
      disp_req[queue] = hold_state_r[queue] == HOLD_FULL && i_queue_cfg[queue].enable
          && !pause_eff[queue] && !resetting_r[queue] && !cmd_busy_r[queue]
          && (!hold_is_cmd[queue] || (jobs_r[queue] == '0 && inv_state_r == INV_IDLE));
    end
  end

  // Kept apart from the requests above, which feed the arbiters that these
  // decode. In one block the simulator sees a combinational loop.
  always_comb begin
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      fetched[queue] = fetch_load && int'(fetch_grant_idx) == queue;
      taken[queue]   = take && int'(grant_queue) == queue;
      retired[queue] = (job_retire || cmd_retire) && int'(retire_queue) == queue;
    end
  end

  // Fetch while the ring has entries and a completion entry can be promised
  always_comb begin
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      cpl_used[queue] = {1'b0, cpl_tail[queue] - i_queue_cfg[queue].cpl_head}
          + (RING_PTR_W + 1)'(promised_r[queue]);
      cpl_size[queue] = CPL_SIZE_W'(1) << i_queue_cfg[queue].cpl_size_log2;
      fetch_ok_nxt[queue] = i_queue_cfg[queue].enable && !pause_eff[queue]
          && !resetting_r[queue] && settle_r[queue] == '0
          && i_queue_cfg[queue].ring_size_log2 != '0
          && i_queue_cfg[queue].ring_tail != ring_head_r[queue]
          && CPL_SIZE_W'(cpl_used[queue]) < cpl_size[queue];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_ok_r <= '0;
    end else begin
      fetch_ok_r <= fetch_ok_nxt;
    end
  end

  nh_rr_arb #(
      .N(NUM_QUEUES)
  ) u_fetch_arb (
      .i_clk,
      .i_rst_n,
      .i_req      (fetch_req),
      .i_take     (fetch_load),
      .o_grant    (fetch_grant),
      .o_grant_idx(fetch_grant_idx),
      .o_any      (fetch_any)
  );

  assign fetch_load = fetch_any && (!fetch_valid_r || fetch_ready);

  always_comb begin
    fetch_mask = '1;
    if (i_queue_cfg[fetch_grant_idx].ring_size_log2 < RING_SIZE_W'(RING_PTR_W)) begin
      fetch_mask = ~(RING_PTR_W'('1) << i_queue_cfg[fetch_grant_idx].ring_size_log2);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_valid_r <= 1'b0;
    end else if (fetch_load) begin
      fetch_valid_r <= 1'b1;
    end else if (fetch_ready) begin
      fetch_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fetch_load) begin
      fetch_queue_r <= fetch_grant_idx;
      fetch_addr_r <= {
        i_queue_cfg[fetch_grant_idx].ring_base[ADDR_W-1:RING_ENTRY_SHIFT]
            + (ADDR_W - RING_ENTRY_SHIFT)'(ring_head_r[fetch_grant_idx] & fetch_mask),
        RING_ENTRY_SHIFT'(0)
      };
    end
  end

  // Control reads
  nh_qmgr_rd u_rd (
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
      .i_fetch_valid      (fetch_valid_r),
      .o_fetch_ready      (fetch_ready),
      .i_fetch_queue      (fetch_queue_r),
      .i_fetch_addr       (fetch_addr_r),
      .o_fetch_beat_valid (beat_valid),
      .o_fetch_beat_second(beat_second),
      .o_fetch_beat_data  (beat_data),
      .o_fetch_end        (fetch_end),
      .o_fetch_reason     (fetch_reason),
      .o_fetch_queue      (fetch_queue),
      .o_late             (late_rd),
      .i_late_hold        (late_rd_hold_r)
  );

  // Holding registers fill from the fetch beats
  always_ff @(posedge i_clk) begin
    if (beat_valid) begin
      if (beat_second) begin
        hold_desc_r[fetch_queue] <= desc_from_beat1(hold_desc_r[fetch_queue], beat_data);
      end else begin
        hold_desc_r[fetch_queue] <= desc_from_beat0(hold_desc_r[fetch_queue], beat_data);
      end
    end
  end

  // Dispatch arbitration, one job or command at a time
  nh_wrr_arb #(
      .N       (NUM_QUEUES),
      .WEIGHT_W(WRR_WEIGHT_W)
  ) u_disp_arb (
      .i_clk,
      .i_rst_n,
      .i_req      (disp_req),
      .i_weight   (queue_weight),
      .i_take     (take),
      .o_grant    (disp_grant),
      .o_grant_idx(grant_queue),
      .o_any      (disp_any)
  );

  nh_find_first #(
      .N(NUM_JOB_SLOTS)
  ) u_free_slot (
      .i_vec   (~slot_busy_r),
      .o_found (slot_found),
      .o_idx   (free_slot),
      .o_onehot(free_onehot)
  );

  assign take_cmd = disp_any && disp_state_r == DISP_IDLE && hold_is_cmd[grant_queue];
  assign take_job = disp_any && disp_state_r == DISP_IDLE && !hold_is_cmd[grant_queue]
      && slot_found;
  assign take = take_cmd || take_job;

  // Field checks that need no table, and the end of the last output row
  assign last_bag = disp_desc_r.num_bags - 1'b1;
  assign elem_mask = disp_desc_r.idx64 ? 3'b111 : 3'b011;

  always_ff @(posedge i_clk) begin
    field_bad_r <= disp_desc_r.opcode != OP_JOB || disp_desc_r.out_fmt == 2'd3
        || (disp_desc_r.offsets_addr[2:0] & elem_mask) != '0
        || (disp_desc_r.indices_addr[2:0] & elem_mask) != '0
        || (disp_desc_r.pool == POOL_WSUM && disp_desc_r.weights_addr[1:0] != '0)
        || (disp_desc_r.dest == DEST_MEM
            && (disp_desc_r.out_base[1:0] != '0 || disp_desc_r.out_stride[1:0] != '0));
    no_weights_r <= disp_desc_r.pool == POOL_WSUM && !disp_desc_r.has_weights;

    // Bag count times stride in two 16-bit halves, summed the cycle after
    row_span_lo_r <= last_bag * disp_desc_r.out_stride[15:0];
    row_span_hi_r <= last_bag * disp_desc_r.out_stride[31:16];
    last_row_start_r <= (ADDR_W + 2)'(disp_desc_r.out_base)
        + ((ADDR_W + 2)'(row_span_hi_r) << 16) + (ADDR_W + 2)'(row_span_lo_r);
  end

  // Size checks need the table's dimension and are skipped when the lookup failed
  assign out_row_bytes = (disp_desc_r.out_fmt == OUT_FP32)
      ? {tdesc_rsp_r.desc.dim, 2'b00} : {1'b0, tdesc_rsp_r.desc.dim, 1'b0};
  assign size_bad = disp_desc_r.dest == DEST_MEM && tdesc_rsp_r.ok
      && (disp_desc_r.out_stride < OUT_STRIDE_W'(out_row_bytes)
          || (disp_desc_r.num_bags != '0
              && last_row_start_r + (ADDR_W + 2)'(out_row_bytes) > (ADDR_W + 2)'(1) << ADDR_W));

  always_comb begin
    check_reject = 1'b1;
    if (disp_ring_reason_r != ERR_NONE) begin
      check_reason = disp_ring_reason_r;
    end else if (field_bad_r || size_bad) begin
      check_reason = ERR_BAD_FIELD;
    end else if (no_weights_r) begin
      check_reason = ERR_NO_WEIGHTS;
    end else if (!tdesc_rsp_r.ok) begin
      check_reason = tdesc_rsp_r.reason;
    end else begin
      check_reject = 1'b0;
      check_reason = ERR_NONE;
    end
  end

  assign dispatched = disp_state_r == DISP_SEND && i_dispatch_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      disp_state_r <= DISP_IDLE;
    end else begin
      unique case (disp_state_r)
        DISP_IDLE: begin
          if (take_job) begin
            disp_state_r <= DISP_LOOKUP;
          end
        end
        DISP_LOOKUP: begin
          if (i_tdesc_req_ready) begin
            disp_state_r <= DISP_WAIT;
          end
        end
        DISP_WAIT: begin
          if (i_tdesc_rsp_valid) begin
            disp_state_r <= DISP_CHECK;
          end
        end
        DISP_CHECK: begin
          if (!(check_reject && reject_pend_r)) begin
            disp_state_r <= DISP_SEND;
          end
        end
        DISP_SEND: begin
          if (i_dispatch_ready) begin
            disp_state_r <= DISP_IDLE;
          end
        end
        default: disp_state_r <= DISP_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (take_job) begin
      disp_queue_r <= grant_queue;
      disp_slot_r <= free_slot;
      disp_desc_r <= hold_desc_r[grant_queue];
      disp_ring_reason_r <= hold_reason_r[grant_queue];
      if (hold_reason_r[grant_queue] != ERR_NONE) begin
        disp_desc_r.opcode   <= '0;
        disp_desc_r.table_id <= '0;
        disp_desc_r.tag      <= '0;
      end
    end
    if (disp_state_r == DISP_WAIT && i_tdesc_rsp_valid) begin
      tdesc_rsp_r <= i_tdesc_rsp;
    end
    if (disp_state_r == DISP_CHECK) begin
      dispatch_r.slot <= disp_slot_r;
      dispatch_r.reject <= check_reject;
      dispatch_r.reason <= check_reason;
      slot_opcode_r[disp_slot_r] <= disp_desc_r.opcode;
      slot_reject_r[disp_slot_r] <= check_reject;
      slot_reason_r[disp_slot_r] <= check_reason;
      ctx_r[disp_slot_r] <= job_ctx_from_desc(disp_queue_r, disp_desc_r, tdesc_rsp_r.desc);
    end
  end

  assign o_tdesc_req_valid = disp_state_r == DISP_LOOKUP;
  assign o_tdesc_req_table = disp_desc_r.table_id;
  assign o_dispatch_valid = disp_state_r == DISP_SEND;
  assign o_dispatch = dispatch_r;
  assign o_job_start_valid = dispatched;
  assign o_job_start_slot = dispatch_r.slot;
  assign o_job_ctx = ctx_r;

  // Invalidate commands
  assign o_inv_valid = inv_state_r == INV_SEND;
  assign o_inv = inv_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inv_state_r <= INV_IDLE;
    end else begin
      unique case (inv_state_r)
        INV_IDLE: begin
          if (take_cmd) begin
            inv_state_r <= INV_PREP;
          end
        end
        INV_PREP: inv_state_r <= INV_SEND;
        INV_SEND: begin
          if (i_inv_ready) begin
            inv_state_r <= i_inv_done ? INV_RECORD : INV_WAIT;
          end
        end
        INV_WAIT: begin
          if (i_inv_done) begin
            inv_state_r <= INV_RECORD;
          end
        end
        INV_RECORD: begin
          if (cmd_ready) begin
            inv_state_r <= INV_WRITTEN;
          end
        end
        INV_WRITTEN: begin
          if (cmd_retire) begin
            inv_state_r <= INV_IDLE;
          end
        end
        default:  inv_state_r <= INV_IDLE;
      endcase
    end
  end

  // The limit is exclusive, so it rounds the end byte up to a sector. An end
  // within the top sector of the address space saturates to the last sector.
  assign inv_limit = (SECTOR_ADDR_W + 1)'(inv_end_r[ADDR_W-1:SECTOR_OFFSET_W])
      + (SECTOR_ADDR_W + 1)'(inv_end_r[SECTOR_OFFSET_W-1:0] != '0);

  always_ff @(posedge i_clk) begin
    if (take_cmd) begin
      inv_queue_r  <= grant_queue;
      inv_opcode_r <= hold_desc_r[grant_queue].opcode;
      inv_tag_r    <= hold_desc_r[grant_queue].tag;
      inv_r.all    <= hold_desc_r[grant_queue].opcode == OP_INV_ALL;
      inv_r.start  <= hold_desc_r[grant_queue].offsets_addr[ADDR_W-1:SECTOR_OFFSET_W];
      inv_end_r    <= hold_desc_r[grant_queue].indices_addr;
    end
    if (inv_state_r == INV_PREP) begin
      inv_r.limit <= inv_limit[SECTOR_ADDR_W] ? '1 : inv_limit[SECTOR_ADDR_W-1:0];
    end
  end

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
      .i_push_valid     (dispatched),
      .i_push_slot      (dispatch_r.slot),
      .i_job_ctx        (ctx_r),
      .i_slot_opcode    (slot_opcode_r),
      .i_slot_reject    (slot_reject_r),
      .i_slot_reason    (slot_reason_r),
      .i_csr_job_end,
      .i_agen_skipped,
      .i_fin_job,
      .i_job_done_valid,
      .i_job_done,
      .i_cmd_valid      (inv_state_r == INV_RECORD),
      .o_cmd_ready      (cmd_ready),
      .i_cmd_queue      (inv_queue_r),
      .i_cmd_opcode     (inv_opcode_r),
      .i_cmd_tag        (inv_tag_r),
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
      .i_late_hold      (late_wr_hold_r)
  );

  // Per-queue state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int queue = 0; queue < NUM_QUEUES; queue++) begin
        hold_state_r[queue]  <= HOLD_EMPTY;
        hold_reason_r[queue] <= ERR_NONE;
      end
      ring_head_r   <= '0;
      promised_r    <= '0;
      jobs_r        <= '0;
      cmd_busy_r    <= '0;
      abort_pause_r <= '0;
      resetting_r   <= '0;
      settle_r      <= '0;
    end else begin
      for (int queue = 0; queue < NUM_QUEUES; queue++) begin
        settle_r[queue] <= settle_r[queue] >> 1;

        // Holding register
        if (fetched[queue]) begin
          hold_state_r[queue] <= HOLD_FETCHING;
        end else if (fetch_end && int'(fetch_queue) == queue) begin
          hold_state_r[queue]  <= HOLD_FULL;
          hold_reason_r[queue] <= fetch_reason;
          ring_head_r[queue]   <= ring_head_r[queue] + 1'b1;
        end else if (taken[queue]) begin
          hold_state_r[queue] <= HOLD_EMPTY;
        end

        // Completion entries promised to fetched and running jobs
        promised_r[queue] <= promised_r[queue] + PROMISE_W'(fetched[queue])
            - PROMISE_W'(retired[queue]);
        jobs_r[queue] <= jobs_r[queue] + JOBS_W'(taken[queue] && take_job)
            - JOBS_W'(retired[queue] && job_retire);
        if (taken[queue] && take_cmd) begin
          cmd_busy_r[queue] <= 1'b1;
        end else if (cmd_retire && int'(retire_queue) == queue) begin
          cmd_busy_r[queue] <= 1'b0;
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
          hold_state_r[queue]  <= HOLD_EMPTY;
          ring_head_r[queue]   <= '0;
          promised_r[queue]    <= '0;
          abort_pause_r[queue] <= 1'b0;
          resetting_r[queue]   <= 1'b0;
          settle_r[queue]      <= '1;
        end
      end
    end
  end

  // Job slots
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_busy_r  <= '0;
      slot_sent_r  <= '0;
      slot_queue_r <= '0;
    end else begin
      if (take_job) begin
        slot_busy_r[free_slot]  <= 1'b1;
        slot_sent_r[free_slot]  <= 1'b0;
        slot_queue_r[free_slot] <= grant_queue;
      end
      if (dispatched) begin
        slot_sent_r[dispatch_r.slot] <= 1'b1;
      end
      if (job_retire) begin
        slot_busy_r[job_retire_slot] <= 1'b0;
      end
    end
  end

  // Aborts go to every job of the queue still in nh_csr, once it was sent there
  assign abort_req = i_queue_abort | i_queue_reset;

  // A slot retiring now is left out, or a later job in it would be aborted
  always_comb begin
    for (int slot = 0; slot < NUM_JOB_SLOTS; slot++) begin
      slot_retiring[slot] = job_retire && int'(job_retire_slot) == slot;
      abort_hit[slot] = slot_busy_r[slot] && !slot_retiring[slot] && abort_req[slot_queue_r[slot]]
          || take_job && int'(free_slot) == slot && abort_req[grant_queue];
    end
  end
  assign abort_ready = abort_pend_r & slot_sent_r;

  nh_find_first #(
      .N(NUM_JOB_SLOTS)
  ) u_abort_pick (
      .i_vec   (abort_ready),
      .o_found (abort_found),
      .o_idx   (abort_pick),
      .o_onehot(abort_onehot)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      abort_pend_r  <= '0;
      abort_valid_r <= 1'b0;
      abort_slot_r  <= '0;
    end else begin
      abort_valid_r <= abort_found;
      abort_slot_r  <= abort_pick;
      for (int slot = 0; slot < NUM_JOB_SLOTS; slot++) begin
        if (abort_hit[slot]) begin
          abort_pend_r[slot] <= 1'b1;
        end else if (abort_onehot[slot] || slot_retiring[slot]) begin
          abort_pend_r[slot] <= 1'b0;
        end
      end
    end
  end

  assign o_abort_valid = abort_valid_r;
  assign o_abort_slot = abort_slot_r;

  // Error events, one register for every source
  assign err_load = !err_valid_r || i_err_ready;
  assign err_pick_reject = reject_pend_r;
  assign err_pick_cpl = !err_pick_reject && cpl_err_valid;
  assign err_pick_late_rd = !err_pick_reject && !cpl_err_valid && late_rd_r != '0;
  assign err_pick_late_wr = !err_pick_reject && !cpl_err_valid && late_rd_r == '0
      && late_wr_r != '0;
  assign cpl_err_ready = err_load && err_pick_cpl;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reject_pend_r  <= 1'b0;
      late_rd_r      <= '0;
      late_wr_r      <= '0;
      late_rd_hold_r <= 1'b0;
      late_wr_hold_r <= 1'b0;
      err_valid_r    <= 1'b0;
    end else begin
      if (disp_state_r == DISP_CHECK && check_reject && !reject_pend_r) begin
        reject_pend_r <= 1'b1;
      end else if (err_load && err_pick_reject) begin
        reject_pend_r <= 1'b0;
      end

      late_rd_r <= late_rd_r + LATE_COUNT_W'(late_rd) - LATE_COUNT_W'(err_load && err_pick_late_rd);
      late_wr_r <= late_wr_r + LATE_COUNT_W'(late_wr) - LATE_COUNT_W'(err_load && err_pick_late_wr);
      late_rd_hold_r <= late_rd_r >= LATE_COUNT_W'(LATE_HOLD);
      late_wr_hold_r <= late_wr_r >= LATE_COUNT_W'(LATE_HOLD);

      if (err_load) begin
        err_valid_r <= err_pick_reject || err_pick_cpl || err_pick_late_rd || err_pick_late_wr;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (disp_state_r == DISP_CHECK && check_reject && !reject_pend_r) begin
      reject_event_r          <= '0;
      reject_event_r.reason   <= check_reason;
      reject_event_r.queue    <= disp_queue_r;
      reject_event_r.job_tag  <= disp_desc_r.tag;
      reject_event_r.table_id <= disp_desc_r.table_id;
    end
    if (err_load) begin
      if (err_pick_reject) begin
        err_event_r <= reject_event_r;
      end else if (err_pick_cpl) begin
        err_event_r <= cpl_err_event;
      end else begin
        err_event_r        <= '0;
        err_event_r.reason <= ERR_LATE_RESPONSE;
      end
    end
  end

  assign o_err_valid = err_valid_r;
  assign o_err_event = err_event_r;

  // Queue status. A queue is busy while it has work in flight or a descriptor
  // fetched or on its way.
  always_comb begin
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      o_queue_status[queue].ring_head = ring_head_r[queue];
      o_queue_status[queue].cpl_tail = cpl_tail[queue];
      o_queue_status[queue].jobs_in_flight = in_flight[queue];
      o_queue_status[queue].paused = pause_eff[queue] && in_flight[queue] == '0;
      o_queue_status[queue].resetting = resetting_r[queue];
      o_queue_status[queue].busy = in_flight[queue] != '0 || hold_state_r[queue] != HOLD_EMPTY;
    end
  end

  logic unused_qmgr;
  assign unused_qmgr = ^{fetch_grant, disp_grant, free_onehot};

`ifndef SYNTHESIS
  // A simulator may see a clock edge before reset is applied, so the checks
  // start with the first reset edge
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge i_clk) reset_seen <= reset_seen || !i_rst_n;

  a_dispatch_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      o_dispatch_valid && !i_dispatch_ready |=> o_dispatch_valid && $stable(
      o_dispatch
  ))
  else $error("nh_qmgr: dispatch changed before it was accepted");

  a_tdesc_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      o_tdesc_req_valid && !i_tdesc_req_ready |=> o_tdesc_req_valid && $stable(
      o_tdesc_req_table
  ))
  else $error("nh_qmgr: table lookup changed before it was accepted");

  a_tdesc_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      i_tdesc_rsp_valid |-> disp_state_r == DISP_WAIT)
  else $error("nh_qmgr: table descriptor response without a lookup");

  a_inv_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      o_inv_valid && !i_inv_ready |=> o_inv_valid && $stable(
      o_inv
  ))
  else $error("nh_qmgr: invalidate changed before it was accepted");

  a_inv_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      i_inv_done |-> inv_state_r == INV_WAIT || inv_state_r == INV_SEND && i_inv_ready)
  else $error("nh_qmgr: invalidate done without an invalidate");

  a_err_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      o_err_valid && !i_err_ready |=> o_err_valid && $stable(
      o_err_event
  ))
  else $error("nh_qmgr: error event changed before it was accepted");

  a_job_done_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      i_job_done_valid |-> slot_busy_r[i_job_done.slot] && slot_sent_r[i_job_done.slot])
  else $error("nh_qmgr: job done for slot %0d, which holds no dispatched job", i_job_done.slot);

  a_slots_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen) $countones(
      slot_busy_r
  ) == 32'(jobs_r[0]) + 32'(jobs_r[1]) + 32'(jobs_r[2]) + 32'(jobs_r[3]) + 32'(jobs_r[4]) +
      32'(jobs_r[5]) + 32'(jobs_r[6]) + 32'(jobs_r[7]))
  else $error("nh_qmgr: busy job slots and per-queue job counts disagree");

  a_late_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen) late_rd_r != '1 && late_wr_r != '1)
  else $error("nh_qmgr: late response count about to wrap");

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

    a_promise_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
        promised_r[queue] <= PROMISE_W'(NUM_JOB_SLOTS + 1))
    else $error("nh_qmgr: queue %0d promised more entries than it can hold", queue);
  end

  a_no_valid_in_reset :
  assert property (@(posedge i_clk) !i_rst_n && reset_seen |=> !o_dispatch_valid && !o_tdesc_req_valid
      && !o_inv_valid && !o_abort_valid && !o_err_valid && !o_job_start_valid
      && !o_ctrl_rd_req_ready)
  else $error("nh_qmgr: valid or ready high in reset");
`endif

endmodule
