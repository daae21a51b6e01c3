// Dispatch. Queues with a descriptor ready are served by weighted round-robin,
// one job or command at a time. A job takes a free job slot, looks up its
// table, is checked against its fields and the table, and goes to nh_csr with
// its verdict, so rejected jobs complete in order with the rest. A PREFETCH
// takes the same path, but once it passes it is handed to nh_pf instead of
// nh_csr and its slot completes on its own. An UPDATE that passes goes to
// nh_qmgr_upd, which runs its start walk and sends it to nh_csr later, so
// dispatch moves on meanwhile. A rejection is also held as an error event
// until the error register takes it.
module nh_qmgr_disp
  import nh_pkg::*;
  import nh_qmgr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Ready queues
    input logic        [NUM_QUEUES-1:0]                   i_disp_req,
    input logic        [NUM_QUEUES-1:0][WRR_WEIGHT_W-1:0] i_weight,
    input job_desc_t   [NUM_QUEUES-1:0]                   i_hold_desc,
    input err_reason_e [NUM_QUEUES-1:0]                   i_hold_reason,
    input logic        [NUM_QUEUES-1:0]                   i_hold_is_cmd,
    input logic        [NUM_QUEUES-1:0][  CACHE_WAYS-1:0] i_cache_ways,

    // Events that make a PREFETCH snapshot stale
    input logic [NUM_QUEUES-1:0] i_abort_req,
    input logic [NUM_QUEUES-1:0] i_ways_write,
    input logic                  i_commit_valid,
    input logic [   TABLE_W-1:0] i_commit_table,

    // Grant
    input  logic                  i_slot_found,
    input  logic [JOB_SLOT_W-1:0] i_free_slot,
    output logic                  o_take_job,
    output logic                  o_take_cmd,
    output logic [   QUEUE_W-1:0] o_grant_queue,

    // Table descriptor lookup
    output logic                     o_tdesc_req_valid,
    input  logic                     i_tdesc_req_ready,
    output logic       [TABLE_W-1:0] o_tdesc_req_table,
    input  logic                     i_tdesc_rsp_valid,
    input  tdesc_rsp_t               i_tdesc_rsp,

    // Dispatch to nh_csr, once nh_qmgr_upd lets the send through
    output logic                                 o_send_req,
    input  logic                                 i_send_allow,
    output logic                                 o_dispatch_valid,
    input  logic                                 i_dispatch_ready,
    output dispatch_t                            o_dispatch,
    output logic                                 o_job_start_valid,
    output logic        [   JOB_SLOT_W-1:0]      o_job_start_slot,
    output job_ctx_t    [NUM_JOB_SLOTS-1:0]      o_job_ctx,
    output logic        [NUM_JOB_SLOTS-1:0][3:0] o_slot_opcode,
    output logic        [NUM_JOB_SLOTS-1:0]      o_slot_reject,
    output err_reason_e [NUM_JOB_SLOTS-1:0]      o_slot_reason,

    // Hand-off of a PREFETCH that passed, in the cycle of its job start
    output logic    o_pf_cmd_valid,
    output pf_cmd_t o_pf_cmd,

    // Hand-off of an UPDATE that passed, to its start walk
    output logic       o_upd_start_valid,
    output upd_start_t o_upd_start,

    // Rejection events
    output logic       o_reject_valid,
    input  logic       i_reject_ready,
    output err_event_t o_reject_event
);

  localparam int OUT_ROW_W = DIM_W + 2;

  logic        [   NUM_QUEUES-1:0]      disp_grant;
  logic                                 disp_any;
  disp_state_e                          disp_state_r;
  logic        [      QUEUE_W-1:0]      disp_queue_r;
  logic        [   JOB_SLOT_W-1:0]      disp_slot_r;
  job_desc_t                            disp_desc_r;
  err_reason_e                          disp_ring_reason_r;
  tdesc_rsp_t                           tdesc_rsp_r;
  logic        [   CACHE_WAYS-1:0]      disp_ways_r;
  logic                                 field_bad_r;
  logic                                 no_weights_r;
  logic        [        BAG_W-1:0]      last_bag;
  logic        [              2:0]      elem_mask;
  logic        [              2:0]      index_mask;
  logic                                 delta_bad;
  logic        [             31:0]      row_span_lo_r;
  logic        [             31:0]      row_span_hi_r;
  logic        [       ADDR_W+1:0]      last_row_start_r;
  logic        [    OUT_ROW_W-1:0]      out_row_bytes;
  logic                                 size_bad;
  logic                                 check_reject;
  err_reason_e                          check_reason;
  dispatch_t                            dispatch_r;
  job_ctx_t    [NUM_JOB_SLOTS-1:0]      ctx_r;
  logic        [NUM_JOB_SLOTS-1:0][3:0] slot_opcode_r;
  logic        [NUM_JOB_SLOTS-1:0]      slot_reject_r;
  err_reason_e [NUM_JOB_SLOTS-1:0]      slot_reason_r;
  logic                                 reject_pend_r;
  err_event_t                           reject_event_r;
  logic                                 reject_load;
  logic                                 is_prefetch;
  logic                                 list_bad;
  logic                                 pf_send_r;
  pf_cmd_t                              pf_cmd_r;
  logic                                 snapped_r;
  logic                                 pf_stale_r;
  logic                                 stale_now;
  logic                                 is_update;
  logic                                 update_field_bad;
  logic        [             31:0]      grad_span_lo_r;
  logic        [             31:0]      grad_span_hi_r;
  logic        [         ADDR_W:0]      grad_end_r;
  logic        [        DIM_W+2:0]      elem_bytes;
  logic                                 update_size_bad;
  logic                                 upd_send_r;

  // Dispatch arbitration
  nh_wrr_arb #(
      .N       (NUM_QUEUES),
      .WEIGHT_W(WRR_WEIGHT_W)
  ) u_disp_arb (
      .i_clk,
      .i_rst_n,
      .i_req      (i_disp_req),
      .i_weight,
      .i_take     (o_take_cmd || o_take_job),
      .o_grant    (disp_grant),
      .o_grant_idx(o_grant_queue),
      .o_any      (disp_any)
  );

  assign o_take_cmd = disp_any && disp_state_r == DISP_IDLE && i_hold_is_cmd[o_grant_queue];
  assign o_take_job = disp_any && disp_state_r == DISP_IDLE && !i_hold_is_cmd[o_grant_queue]
      && i_slot_found;

  // Field checks that need no table, and the end of the last output row
  assign last_bag = disp_desc_r.num_bags - 1'b1;
  assign elem_mask = disp_desc_r.idx64 ? 3'b111 : 3'b011;

  // A delta job aligns its indices to the code size and its bases to 4 bytes
  assign index_mask = ~(3'b111 << index_size_log(
      disp_desc_r.idx64, disp_desc_r.delta, code_w_e'(disp_desc_r.code_w)
  ));

  assign delta_bad = disp_desc_r.delta
      && (code_w_e'(disp_desc_r.code_w) == CODE_INVALID || disp_desc_r.bases_addr[1:0] != '0);

  // A PREFETCH uses only TABLE, IDX64, JOB_TAG, COUNT and LIST, and its only
  // field check is the alignment of LIST (words 4 and 5, where a job keeps
  // INDICES)
  assign is_prefetch = disp_desc_r.opcode == OP_PREFETCH;
  assign list_bad = (disp_desc_r.indices_addr[2:0] & elem_mask) != '0;

  // An UPDATE names GRAD and GRAD_STRIDE in the words of OUT_BASE and
  // OUT_STRIDE, and ROWS in those of BASES
  assign is_update = disp_desc_r.opcode == OP_UPDATE;
  assign update_field_bad = disp_desc_r.pool == POOL_MEAN || disp_desc_r.pool == POOL_MAX
      || disp_desc_r.delta || (disp_desc_r.offsets_addr[2:0] & elem_mask) != '0
      || (disp_desc_r.indices_addr[2:0] & elem_mask) != '0
      || (disp_desc_r.bases_addr[2:0] & elem_mask) != '0
      || (disp_desc_r.pool == POOL_WSUM && disp_desc_r.weights_addr[1:0] != '0)
      || disp_desc_r.out_base[1:0] != '0 || disp_desc_r.out_stride[1:0] != '0;

  always_ff @(posedge i_clk) begin
    if (is_prefetch) begin
      field_bad_r <= list_bad;
    end else if (is_update) begin
      field_bad_r <= update_field_bad;
    end else begin
      field_bad_r <= disp_desc_r.opcode != OP_JOB || disp_desc_r.out_fmt == 2'd3
          || (disp_desc_r.offsets_addr[2:0] & elem_mask) != '0
          || (disp_desc_r.indices_addr[2:0] & index_mask) != '0 || delta_bad
          || (disp_desc_r.pool == POOL_WSUM && disp_desc_r.weights_addr[1:0] != '0)
          || (disp_desc_r.dest == DEST_MEM
              && (disp_desc_r.out_base[1:0] != '0 || disp_desc_r.out_stride[1:0] != '0));
    end
    no_weights_r <= !is_prefetch && disp_desc_r.pool == POOL_WSUM && !disp_desc_r.has_weights;

    // Bag count times stride in two 16-bit halves, summed the cycle after
    row_span_lo_r <= last_bag * disp_desc_r.out_stride[15:0];
    row_span_hi_r <= last_bag * disp_desc_r.out_stride[31:16];
    last_row_start_r <= (ADDR_W + 2)'(disp_desc_r.out_base)
        + ((ADDR_W + 2)'(row_span_hi_r) << 16) + (ADDR_W + 2)'(row_span_lo_r);

    // End of an UPDATE's gradient rows, GRAD + GRAD_ROWS x GRAD_STRIDE, the
    // same way. Below 2^48 + 2^48 it fits one bit past the address.
    grad_span_lo_r <= disp_desc_r.grad_rows[15:0] * disp_desc_r.out_stride[15:0];
    grad_span_hi_r <= disp_desc_r.grad_rows[31:16] * disp_desc_r.out_stride[15:0];
    grad_end_r <= (ADDR_W + 1)'(disp_desc_r.out_base) + ((ADDR_W + 1)'(grad_span_hi_r) << 16)
        + (ADDR_W + 1)'(grad_span_lo_r);
  end

  // Size checks need the table's dimension and are skipped when the lookup failed
  assign out_row_bytes = (disp_desc_r.out_fmt == OUT_FP32)
      ? {tdesc_rsp_r.desc.dim, 2'b00} : {1'b0, tdesc_rsp_r.desc.dim, 1'b0};
  assign size_bad = is_update ? update_size_bad : !is_prefetch && disp_desc_r.dest == DEST_MEM
      && tdesc_rsp_r.ok && (disp_desc_r.out_stride < OUT_STRIDE_W'(out_row_bytes)
          || (disp_desc_r.num_bags != '0
              && last_row_start_r + (ADDR_W + 2)'(out_row_bytes) > (ADDR_W + 2)'(1) << ADDR_W));

  // The trained table holds FP32 rows with the momentum word after them. A
  // committed table already ends within 2^48, so only a last row that ends
  // right at 2^48 leaves no room for the momentum word.
  assign elem_bytes = {1'b0, tdesc_rsp_r.desc.dim, 2'b00};
  assign update_size_bad = tdesc_rsp_r.ok && (tdesc_rsp_r.desc.fmt != FMT_FP32
      || {1'b0, tdesc_rsp_r.desc.stride} < (STRIDE_W + 1)'(elem_bytes) + (STRIDE_W + 1)'(4)
      || disp_desc_r.out_stride[GRAD_STRIDE_W-1:0] < GRAD_STRIDE_W'(elem_bytes)
      || grad_end_r > (ADDR_W + 1)'(1) << ADDR_W || tdesc_rsp_r.end_at_limit);

  always_comb begin
    check_reject = 1'b1;
    if (disp_ring_reason_r != ERR_NONE) begin
      check_reason = disp_ring_reason_r;
    end else if (field_bad_r) begin
      check_reason = ERR_BAD_FIELD;
    end else if (no_weights_r) begin
      check_reason = ERR_NO_WEIGHTS;
    end else if (!tdesc_rsp_r.ok) begin
      check_reason = tdesc_rsp_r.reason;
    end else if (size_bad) begin
      check_reason = ERR_BAD_FIELD;
    end else begin
      check_reject = 1'b0;
      check_reason = ERR_NONE;
    end
  end

  // Dispatch state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      disp_state_r <= DISP_IDLE;
    end else begin
      unique case (disp_state_r)
        DISP_IDLE: begin
          if (o_take_job) begin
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
          if (i_send_allow && (pf_send_r || upd_send_r || i_dispatch_ready)) begin
            disp_state_r <= DISP_IDLE;
          end
        end
        default: disp_state_r <= DISP_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_take_job) begin
      disp_queue_r <= o_grant_queue;
      disp_slot_r <= i_free_slot;
      disp_desc_r <= i_hold_desc[o_grant_queue];
      disp_ring_reason_r <= i_hold_reason[o_grant_queue];
      if (i_hold_reason[o_grant_queue] != ERR_NONE) begin
        disp_desc_r.opcode   <= '0;
        disp_desc_r.table_id <= '0;
        disp_desc_r.tag      <= '0;
      end
    end
    // CACHE_WAYS is taken in the cycle the descriptor RAM is read, so a job
    // sees the partition and the table as of one moment
    if (o_tdesc_req_valid && i_tdesc_req_ready) begin
      disp_ways_r <= i_cache_ways[disp_queue_r];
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
      ctx_r[disp_slot_r] <= job_ctx_from_desc(
          disp_queue_r, disp_ways_r, disp_desc_r, tdesc_rsp_r.desc
      );
      pf_cmd_r.queue <= disp_queue_r;
      pf_cmd_r.tag <= disp_desc_r.tag;
      pf_cmd_r.table_id <= disp_desc_r.table_id;
      pf_cmd_r.tdesc <= tdesc_rsp_r.desc;
      pf_cmd_r.idx64 <= disp_desc_r.idx64;
      pf_cmd_r.list_addr <= disp_desc_r.indices_addr;
      pf_cmd_r.count <= disp_desc_r.num_bags;
      pf_cmd_r.cache_ways <= disp_ways_r;
      pf_cmd_r.dropped <= 1'b0;
    end
  end

  // PREFETCH staleness. A CACHE_WAYS write or a commit of the table is marked
  // from the cycle after the snapshot, since a pulse in the snapshot cycle
  // means the snapshot already holds the new value. An abort or reset of the
  // queue counts from the take, so a command caught anywhere in dispatch is
  // dropped. The hand-off cycle itself is included through stale_now.
  assign stale_now = i_abort_req[disp_queue_r] || snapped_r && (i_ways_write[disp_queue_r]
      || i_commit_valid && i_commit_table == disp_desc_r.table_id);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pf_send_r  <= 1'b0;
      upd_send_r <= 1'b0;
      snapped_r  <= 1'b0;
      pf_stale_r <= 1'b0;
    end else begin
      if (o_take_job) begin
        snapped_r  <= 1'b0;
        pf_stale_r <= i_abort_req[o_grant_queue];
      end else if (disp_state_r != DISP_IDLE) begin
        pf_stale_r <= pf_stale_r || stale_now;
        if (o_tdesc_req_valid && i_tdesc_req_ready) begin
          snapped_r <= 1'b1;
        end
      end
      if (disp_state_r == DISP_CHECK) begin
        pf_send_r  <= is_prefetch && !check_reject;
        upd_send_r <= is_update && !check_reject;
      end
    end
  end

  assign o_tdesc_req_valid = disp_state_r == DISP_LOOKUP;
  assign o_tdesc_req_table = disp_desc_r.table_id;
  // A PREFETCH that passed starts its slot without nh_csr. Its completion
  // record goes through the job path with zero counts. An UPDATE that passed
  // starts its slot when nh_qmgr_upd sends it to nh_csr.
  assign o_send_req = disp_state_r == DISP_SEND;
  assign o_dispatch_valid = disp_state_r == DISP_SEND && i_send_allow && !pf_send_r && !upd_send_r;
  assign o_dispatch = dispatch_r;
  assign o_job_start_valid = disp_state_r == DISP_SEND && i_send_allow
      && (pf_send_r || !upd_send_r && i_dispatch_ready);
  assign o_pf_cmd_valid = disp_state_r == DISP_SEND && i_send_allow && pf_send_r;
  assign o_upd_start_valid = disp_state_r == DISP_SEND && i_send_allow && upd_send_r;
  assign o_upd_start.slot = dispatch_r.slot;
  assign o_upd_start.grad_begin = disp_desc_r.out_base;
  assign o_upd_start.grad_end = grad_end_r;
  assign o_job_start_slot = dispatch_r.slot;
  assign o_job_ctx = ctx_r;
  assign o_slot_opcode = slot_opcode_r;
  assign o_slot_reject = slot_reject_r;
  assign o_slot_reason = slot_reason_r;

  always_comb begin
    o_pf_cmd = pf_cmd_r;
    o_pf_cmd.dropped = pf_stale_r || stale_now;
  end

  // Rejection event, one at a time. A second rejection waits in DISP_CHECK.
  assign reject_load = disp_state_r == DISP_CHECK && check_reject && !reject_pend_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reject_pend_r <= 1'b0;
    end else if (reject_load) begin
      reject_pend_r <= 1'b1;
    end else if (i_reject_ready) begin
      reject_pend_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (reject_load) begin
      reject_event_r          <= '0;
      reject_event_r.reason   <= check_reason;
      reject_event_r.queue    <= disp_queue_r;
      reject_event_r.job_tag  <= disp_desc_r.tag;
      reject_event_r.table_id <= disp_desc_r.table_id;
    end
  end

  assign o_reject_valid = reject_pend_r;
  assign o_reject_event = reject_event_r;

  logic unused_disp;
  assign unused_disp = ^disp_grant;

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
  else $error("nh_qmgr_disp: dispatch changed before it was accepted");

  a_tdesc_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      o_tdesc_req_valid && !i_tdesc_req_ready |=> o_tdesc_req_valid && $stable(
      o_tdesc_req_table
  ))
  else $error("nh_qmgr_disp: table lookup changed before it was accepted");

  a_tdesc_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      i_tdesc_rsp_valid |-> disp_state_r == DISP_WAIT)
  else $error("nh_qmgr_disp: table descriptor response without a lookup");

  a_reject_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      o_reject_valid && !i_reject_ready |=> o_reject_valid && $stable(
      o_reject_event
  ))
  else $error("nh_qmgr_disp: rejection event changed before it was taken");

  a_one_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      !(o_take_job && o_take_cmd))
  else $error("nh_qmgr_disp: job and command taken together");

  a_ways_snapshot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      disp_state_r == DISP_CHECK |=> o_job_ctx[$past(
      disp_slot_r
  )].cache_ways == $past(
      disp_ways_r
  ))
  else $error("nh_qmgr_disp: job context missed its CACHE_WAYS snapshot");

  a_pf_passed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      o_pf_cmd_valid |-> o_job_start_valid && !o_dispatch_valid && !dispatch_r.reject
      && slot_opcode_r[dispatch_r.slot] == OP_PREFETCH)
  else $error("nh_qmgr_disp: PREFETCH handed off without passing its checks");

  a_pf_rejected_to_csr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      disp_state_r == DISP_SEND && dispatch_r.reject |-> !pf_send_r && !upd_send_r
      && (o_dispatch_valid || !i_send_allow))
  else $error("nh_qmgr_disp: rejected PREFETCH kept from nh_csr");

  a_pf_snapshot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      o_pf_cmd_valid |-> o_pf_cmd.cache_ways == disp_ways_r && o_pf_cmd.tdesc == tdesc_rsp_r.desc
      && o_pf_cmd.queue == disp_queue_r)
  else $error("nh_qmgr_disp: PREFETCH handed off with another snapshot");

  a_pf_abort_marks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      o_pf_cmd_valid && i_abort_req[o_pf_cmd.queue] |-> o_pf_cmd.dropped)
  else $error("nh_qmgr_disp: PREFETCH handed off unmarked in the cycle of an abort");

  a_upd_passed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      o_upd_start_valid |-> !o_job_start_valid && !o_dispatch_valid && !dispatch_r.reject
      && slot_opcode_r[dispatch_r.slot] == OP_UPDATE)
  else $error("nh_qmgr_disp: UPDATE handed to its walks without passing its checks");

  a_send_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      o_dispatch_valid && !i_dispatch_ready |=> i_send_allow)
  else $error("nh_qmgr_disp: send taken away from a dispatch on offer");

  a_ways_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      disp_state_r == DISP_WAIT || disp_state_r == DISP_CHECK |=> $stable(
      disp_ways_r
  ))
  else $error("nh_qmgr_disp: CACHE_WAYS snapshot changed after the table lookup");
`endif

endmodule
