// Walks of the UPDATE in flight. Dispatch hands over an UPDATE that passed its
// checks, and we run its start walk over the gradient rows, send it to nh_csr,
// hold back nh_out's job done for it while the end walk over the trained table
// runs, mark the table bad after a failed row write, and only then pass the
// done on to the completion unit. Only one UPDATE is in flight at a time, so
// one sequencer is enough. The walks share the cache's invalidate port with
// the invalidate commands, and the send to nh_csr shares the dispatch port.
module nh_qmgr_upd
  import nh_pkg::*;
  import nh_qmgr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Hand-off from dispatch
    input logic                           i_start_valid,
    input upd_start_t                     i_start,
    input job_ctx_t   [NUM_JOB_SLOTS-1:0] i_job_ctx,

    // Dispatch port, shared with nh_qmgr_disp
    input  logic                       i_disp_send_req,
    output logic                       o_disp_send_allow,
    input  logic                       i_disp_dispatch_valid,
    input  dispatch_t                  i_disp_dispatch,
    input  logic                       i_disp_job_start_valid,
    input  logic      [JOB_SLOT_W-1:0] i_disp_job_start_slot,
    output logic                       o_dispatch_valid,
    input  logic                       i_dispatch_ready,
    output dispatch_t                  o_dispatch,
    output logic                       o_job_start_valid,
    output logic      [JOB_SLOT_W-1:0] o_job_start_slot,

    // Invalidate port, shared with nh_qmgr_cmd
    input  logic     i_cmd_inv_valid,
    output logic     o_cmd_inv_ready,
    input  inv_req_t i_cmd_inv,
    output logic     o_cmd_inv_done,
    output logic     o_inv_valid,
    input  logic     i_inv_ready,
    output inv_req_t o_inv,
    input  logic     i_inv_done,

    // Job done from nh_out and PREFETCH dones, merged for the completion unit
    input  logic                       i_job_done_valid,
    input  job_done_t                  i_job_done,
    input  logic                       i_pf_done_found,
    input  logic      [JOB_SLOT_W-1:0] i_pf_done_slot,
    output logic                       o_pf_done_take,
    output logic                       o_done_valid,
    output job_done_t                  o_done,

    // Trained table marked bad
    output logic               o_table_bad_valid,
    output logic [TABLE_W-1:0] o_table_bad_table
);

  upd_state_e                   state_r;
  logic        [JOB_SLOT_W-1:0] slot_r;
  logic        [    ADDR_W-1:0] grad_begin_r;
  logic        [      ADDR_W:0] grad_end_r;
  logic        [    ADDR_W-1:0] base_r;
  logic        [ ROW_NUM_W-1:0] last_row_r;
  logic        [  STRIDE_W-1:0] stride_r;
  logic        [     DIM_W+2:0] row_bytes_r;
  logic        [    ADDR_W-1:0] span_r;
  logic        [   TABLE_W-1:0] table_r;
  logic        [          31:0] span_lo_r;
  logic        [          31:0] span_hi_r;
  logic        [      ADDR_W:0] table_end_r;
  inv_req_t                     walk_r;
  err_reason_e                  write_reason_r;
  logic        [     BAG_W-1:0] write_bag_r;
  logic                         own_done;
  logic                         upd_inv_valid;
  logic                         upd_inv_ready;
  logic                         upd_inv_done;
  logic                         upd_dispatch_valid;
  logic                         upd_dispatch_ready;
  logic                         upd_done_valid;
  logic                         upd_done_take;

  // Port locks: a requester that offered and was not taken keeps the port
  logic                         disp_lock_r;
  logic                         upd_send_lock_r;
  logic                         disp_first;
  logic                         cmd_lock_r;
  logic                         upd_inv_lock_r;
  logic                         cmd_first;
  logic                         inv_owner_upd_r;

  // Sequence
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= UPD_IDLE;
    end else begin
      unique case (state_r)
        UPD_IDLE: begin
          if (i_start_valid) begin
            state_r <= UPD_START_PREP;
          end
        end
        UPD_START_PREP: state_r <= UPD_START_SEND;
        UPD_START_SEND: begin
          if (upd_inv_ready) begin
            state_r <= UPD_START_WAIT;
          end
        end
        UPD_START_WAIT: begin
          if (upd_inv_done) begin
            state_r <= UPD_DISPATCH;
          end
        end
        UPD_DISPATCH: begin
          if (upd_dispatch_ready) begin
            state_r <= UPD_RUN;
          end
        end
        UPD_RUN: begin
          if (own_done) begin
            state_r <= UPD_END_PREP;
          end
        end
        UPD_END_PREP: state_r <= UPD_END_SEND;
        UPD_END_SEND: begin
          if (upd_inv_ready) begin
            state_r <= UPD_END_WAIT;
          end
        end
        UPD_END_WAIT: begin
          if (upd_inv_done) begin
            state_r <= UPD_MARK;
          end
        end
        UPD_MARK: state_r <= UPD_DONE;
        UPD_DONE: begin
          if (upd_done_take) begin
            state_r <= UPD_IDLE;
          end
        end
        default: state_r <= UPD_IDLE;
      endcase
    end
  end

  // Ranges. The job's table snapshot holds still from the hand-off, so the
  // end of the trained rows, three stages on, is ready long before the job
  // can end.
  always_ff @(posedge i_clk) begin
    if (state_r == UPD_IDLE && i_start_valid) begin
      slot_r       <= i_start.slot;
      grad_begin_r <= i_start.grad_begin;
      grad_end_r   <= i_start.grad_end;
      base_r       <= i_job_ctx[i_start.slot].tdesc.base;
      last_row_r   <= i_job_ctx[i_start.slot].tdesc.last_row;
      stride_r     <= i_job_ctx[i_start.slot].tdesc.stride;
      row_bytes_r  <= {1'b0, i_job_ctx[i_start.slot].tdesc.dim, 2'b00} + (DIM_W + 3)'(4);
      table_r      <= i_job_ctx[i_start.slot].table_id;
    end
    span_lo_r <= last_row_r[15:0] * stride_r;
    span_hi_r <= last_row_r[31:16] * stride_r;
    span_r <= (ADDR_W'(span_hi_r) << 16) + ADDR_W'(span_lo_r);
    table_end_r <= (ADDR_W + 1)'(base_r) + (ADDR_W + 1)'(span_r) + (ADDR_W + 1)'(row_bytes_r);
    if (state_r == UPD_START_PREP) begin
      walk_r <= inv_from_range(grad_begin_r, grad_end_r);
    end
    if (state_r == UPD_END_PREP) begin
      walk_r <= inv_from_range(base_r, table_end_r);
    end
    if (own_done) begin
      write_reason_r <= i_job_done.write_reason;
      write_bag_r    <= i_job_done.write_bag;
    end
  end

  assign own_done = state_r == UPD_RUN && i_job_done_valid && i_job_done.slot == slot_r;

  // Dispatch port. Dispatch goes first unless our send is already on offer.
  assign disp_first = disp_lock_r || !upd_send_lock_r && i_disp_send_req;
  assign upd_dispatch_valid = state_r == UPD_DISPATCH;
  assign upd_dispatch_ready = !disp_first && i_dispatch_ready;
  assign o_disp_send_allow = disp_first;
  assign o_dispatch_valid = disp_first ? i_disp_dispatch_valid : upd_dispatch_valid;

  always_comb begin
    o_dispatch = i_disp_dispatch;
    if (!disp_first) begin
      o_dispatch.slot   = slot_r;
      o_dispatch.reject = 1'b0;
      o_dispatch.reason = ERR_NONE;
    end
  end

  assign o_job_start_valid = i_disp_job_start_valid || upd_dispatch_valid && upd_dispatch_ready;
  assign o_job_start_slot = i_disp_job_start_valid ? i_disp_job_start_slot : slot_r;

  // Invalidate port. Commands go first unless a walk is already on offer, and
  // the cache takes one invalidate at a time, so its done belongs to the last
  // one taken.
  assign cmd_first = cmd_lock_r || !upd_inv_lock_r && i_cmd_inv_valid;
  assign upd_inv_valid = state_r == UPD_START_SEND || state_r == UPD_END_SEND;
  assign upd_inv_ready = !cmd_first && i_inv_ready;
  assign o_cmd_inv_ready = cmd_first && i_inv_ready;
  assign o_inv_valid = cmd_first ? i_cmd_inv_valid : upd_inv_valid;
  assign o_inv = cmd_first ? i_cmd_inv : walk_r;
  assign o_cmd_inv_done = i_inv_done && !inv_owner_upd_r;
  assign upd_inv_done = i_inv_done && inv_owner_upd_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      disp_lock_r     <= 1'b0;
      upd_send_lock_r <= 1'b0;
      cmd_lock_r      <= 1'b0;
      upd_inv_lock_r  <= 1'b0;
      inv_owner_upd_r <= 1'b0;
    end else begin
      disp_lock_r     <= disp_first && i_disp_dispatch_valid && !i_dispatch_ready;
      upd_send_lock_r <= !disp_first && upd_dispatch_valid && !i_dispatch_ready;
      cmd_lock_r      <= cmd_first && i_cmd_inv_valid && !i_inv_ready;
      upd_inv_lock_r  <= !cmd_first && upd_inv_valid && !i_inv_ready;
      if (o_inv_valid && i_inv_ready) begin
        inv_owner_upd_r <= !cmd_first;
      end
    end
  end

  // Done merge. nh_out's done of any other slot passes at once, ours waits for
  // the end walk, and PREFETCH dones fill the cycles left.
  assign upd_done_valid = state_r == UPD_DONE;
  assign upd_done_take  = upd_done_valid && !i_job_done_valid;
  assign o_pf_done_take = i_pf_done_found && !i_job_done_valid && !upd_done_valid;
  assign o_done_valid   = i_job_done_valid && !own_done || upd_done_take || o_pf_done_take;

  always_comb begin
    o_done = i_job_done;
    if (!i_job_done_valid) begin
      o_done = '0;
      o_done.write_reason = ERR_NONE;
      if (upd_done_valid) begin
        o_done.slot = slot_r;
        o_done.write_reason = write_reason_r;
        o_done.write_bag = write_bag_r;
      end else begin
        o_done.slot = i_pf_done_slot;
      end
    end
  end

  // A row write that failed or was retired marks the table before the record
  assign o_table_bad_valid = state_r == UPD_MARK
      && (write_reason_r == ERR_OUT_WRITE || write_reason_r == ERR_OUT_TIMEOUT);
  assign o_table_bad_table = table_r;

`ifndef SYNTHESIS
  // A simulator may see a clock edge before reset is applied, so the checks
  // start with the first reset edge
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge i_clk) reset_seen <= reset_seen || !i_rst_n;

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      i_start_valid |-> state_r == UPD_IDLE)
  else $error("nh_qmgr_upd: UPDATE handed over while another is in flight");

  a_dispatch_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      o_dispatch_valid && !i_dispatch_ready |=> o_dispatch_valid && $stable(
      o_dispatch
  ))
  else $error("nh_qmgr_upd: dispatch changed before it was accepted");

  a_inv_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      o_inv_valid && !i_inv_ready |=> o_inv_valid && $stable(
      o_inv
  ))
  else $error("nh_qmgr_upd: invalidate changed before it was accepted");

  a_one_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      !(i_disp_job_start_valid && upd_dispatch_valid && upd_dispatch_ready))
  else $error("nh_qmgr_upd: two job starts in one cycle");

  a_start_walk_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      upd_dispatch_valid |-> $past(
      state_r
  ) == UPD_START_WAIT || $past(
      state_r
  ) == UPD_DISPATCH)
  else $error("nh_qmgr_upd: UPDATE sent to nh_csr before its start walk ended");

  a_done_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      o_done_valid |-> !(o_done.slot == slot_r && state_r inside {
      UPD_START_PREP, UPD_START_SEND, UPD_START_WAIT, UPD_DISPATCH, UPD_RUN, UPD_END_PREP,
          UPD_END_SEND, UPD_END_WAIT, UPD_MARK
  }))
  else $error("nh_qmgr_upd: job done of the UPDATE passed on before its end walk");

  a_done_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen) $onehot0(
      {i_job_done_valid && !own_done, upd_done_take, o_pf_done_take}
  ))
  else $error("nh_qmgr_upd: two dones merged into one cycle");

  a_mark_before_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      upd_done_valid && (write_reason_r == ERR_OUT_WRITE || write_reason_r == ERR_OUT_TIMEOUT)
      && $past(
      state_r
  ) == UPD_MARK |-> $past(
      o_table_bad_valid
  ))
  else $error("nh_qmgr_upd: failed row write left the table unmarked");
`endif

endmodule
