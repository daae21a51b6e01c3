// Formal harness for the job ends of nh_csr: the first early end of a job
// wins, gives exactly one error record ahead of the job's end, an abort counts
// only while a bag of the job has not closed, and the job's outcome at its end
// of job holds that first cause. The passes, the window, the buffers and the
// read answers are cut, and their end requests, closes and end-of-job tokens
// come freely within what the window promises. Delta jobs add the bases
// stream and its join as one more cut source of end requests.
module nh_fv_csrjob
  import nh_pkg::*;
  import nh_csr_pkg::*;
(
    input logic                     i_clk,
    input logic                     i_rst_n,
    input logic [NUM_JOB_SLOTS-1:0] i_ctx_load,
    input logic [        BAG_W-1:0] i_num_bags,
    input logic [       ADDR_W-1:0] i_offsets_addr,
    input logic [       ADDR_W-1:0] i_indices_addr,
    input logic                     i_delta,
    input logic [              1:0] i_code_w,
    input logic [       ADDR_W-1:0] i_bases_addr,
    input ecc_inject_t              i_ecc_inject,
    input logic                     i_dispatch_offer,
    input dispatch_t                i_dispatch,
    input logic                     i_abort_valid,
    input logic [   JOB_SLOT_W-1:0] i_abort_slot,
    input logic                     i_req_ready,
    input logic                     i_rsp_valid,
    input ctrl_rd_rsp_t             i_rsp,
    input logic                     i_token_ready,
    input logic                     i_err_ready
);

  job_ctx_t     [NUM_JOB_SLOTS-1:0] ctx_r;
  logic                             dispatch_valid_r;
  dispatch_t                        dispatch_r;
  logic                             dispatch_ready;
  logic                             req_valid;
  ctrl_rd_req_t                     req;
  logic                             token_valid;
  token_t                           token;
  job_end_t     [NUM_JOB_SLOTS-1:0] job_end;
  logic                             err_valid;
  err_event_t                       err_event;
  ecc_count_t                       ecc_count;
  logic                             inject_done;
  logic                             dispatch_take;

  assign dispatch_take = dispatch_valid_r && dispatch_ready;

  nh_csr u_dut (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_job_ctx          (ctx_r),
      .i_dispatch_valid   (dispatch_valid_r),
      .o_dispatch_ready   (dispatch_ready),
      .i_dispatch         (dispatch_r),
      .i_abort_valid      (i_abort_valid),
      .i_abort_slot       (i_abort_slot),
      .o_ctrl_rd_req_valid(req_valid),
      .i_ctrl_rd_req_ready(i_req_ready),
      .o_ctrl_rd_req      (req),
      .i_ctrl_rd_rsp_valid(i_rsp_valid),
      .i_ctrl_rd_rsp      (i_rsp),
      .o_token_valid      (token_valid),
      .i_token_ready      (i_token_ready),
      .o_token            (token),
      .o_job_end          (job_end),
      .o_err_valid        (err_valid),
      .i_err_ready        (i_err_ready),
      .o_err_event        (err_event),
      .o_ecc_count        (ecc_count),
      .i_ecc_inject       (i_ecc_inject),
      .o_ecc_inject_done  (inject_done)
  );

  // Job settings come from nh_qmgr and hold from dispatch until the slot is
  // taken again. Dispatch holds until taken and names a slot nh_csr is done
  // with.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctx_r            <= '0;
      dispatch_valid_r <= 1'b0;
      dispatch_r       <= '0;
    end else begin
      for (int slot = 0; slot < NUM_JOB_SLOTS; slot++) begin
        if (i_ctx_load[slot] && !u_dut.active_r[slot]
            && !(dispatch_valid_r && int'(dispatch_r.slot) == slot)) begin
          ctx_r[slot].num_bags     <= i_num_bags;
          ctx_r[slot].offsets_addr <= i_offsets_addr;
          ctx_r[slot].indices_addr <= i_indices_addr;
          ctx_r[slot].queue    <= QUEUE_W'(slot);
          ctx_r[slot].delta    <= i_delta;
          ctx_r[slot].code_w   <= (i_delta && i_code_w != 2'd3) ? code_w_e'(i_code_w) : CODE_8;
          ctx_r[slot].bases_addr <= i_delta ? {i_bases_addr[ADDR_W-1:2], 2'b00} : '0;
        end
      end
      if (dispatch_take) begin
        dispatch_valid_r <= 1'b0;
      end
      if ((!dispatch_valid_r || dispatch_take) && i_dispatch_offer) begin
        dispatch_valid_r <= 1'b1;
        dispatch_r       <= i_dispatch;
      end
    end
  end

  // Harness record per job: its first early end, its error record and its
  // closed bags
  logic        [NUM_JOB_SLOTS-1:0]            ended_r;
  err_reason_e [NUM_JOB_SLOTS-1:0]            first_reason_r;
  logic        [NUM_JOB_SLOTS-1:0][POS_W-1:0] first_pos_r;
  logic        [NUM_JOB_SLOTS-1:0]            rejected_r;
  err_reason_e [NUM_JOB_SLOTS-1:0]            reject_reason_r;
  logic        [NUM_JOB_SLOTS-1:0]            recorded_r;
  logic        [NUM_JOB_SLOTS-1:0][  BAG_W:0] closed_r;
  logic        [NUM_JOB_SLOTS-1:0]            live_r;
  logic        [NUM_JOB_SLOTS-1:0]            eoj_seen_r;
  logic        [NUM_JOB_SLOTS-1:0]            closing;
  logic        [NUM_JOB_SLOTS-1:0]            record_load;

  always_comb begin
    for (int job = 0; job < NUM_JOB_SLOTS; job++) begin
      closing[job] = u_dut.bag_closed && int'(u_dut.bag_closed_job) == job;
      record_load[job] = u_dut.err_load && int'(u_dut.record_job) == job;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ended_r         <= '0;
      first_reason_r  <= {NUM_JOB_SLOTS{ERR_NONE}};
      first_pos_r     <= '0;
      rejected_r      <= '0;
      reject_reason_r <= {NUM_JOB_SLOTS{ERR_NONE}};
      recorded_r      <= '0;
      closed_r        <= '0;
      live_r          <= '0;
      eoj_seen_r      <= '0;
    end else begin
      for (int job = 0; job < NUM_JOB_SLOTS; job++) begin
        if (u_dut.end_set[job]) begin
          ended_r[job]        <= 1'b1;
          first_reason_r[job] <= u_dut.end_sel[job].reason;
          first_pos_r[job]    <= u_dut.end_sel[job].pos;
        end
        if (record_load[job]) begin
          recorded_r[job] <= 1'b1;
        end
        if (closing[job]) begin
          closed_r[job] <= closed_r[job] + 1'b1;
        end
        if (u_dut.eoj && int'(u_dut.eoj_job) == job) begin
          live_r[job]     <= 1'b0;
          eoj_seen_r[job] <= 1'b1;
        end
        if (dispatch_take && int'(dispatch_r.slot) == job) begin
          ended_r[job]         <= 1'b0;
          rejected_r[job]      <= dispatch_r.reject;
          reject_reason_r[job] <= dispatch_r.reason;
          recorded_r[job]      <= 1'b0;
          closed_r[job]        <= '0;
          live_r[job]          <= 1'b1;
          eoj_seen_r[job]      <= 1'b0;
        end
      end
    end
  end

  // Expected outcome at the end of job
  job_end_t [NUM_JOB_SLOTS-1:0] expected_end;

  always_comb begin
    for (int job = 0; job < NUM_JOB_SLOTS; job++) begin
      expected_end[job] = '0;
      expected_end[job].bags = closed_r[job];
      if (rejected_r[job]) begin
        expected_end[job].status = STATUS_REJECTED;
        expected_end[job].reason = reject_reason_r[job];
      end else if (ended_r[job]) begin
        expected_end[job].status = (first_reason_r[job] == ERR_ABORTED) ? STATUS_ABORTED
                                                                        : STATUS_REJECTED;
        expected_end[job].reason = first_reason_r[job];
        expected_end[job].position = INDEX_W'(first_pos_r[job]);
      end else begin
        expected_end[job].status = STATUS_OK;
        expected_end[job].reason = ERR_NONE;
      end
    end
  end

  logic unused_outputs;
  assign unused_outputs = ^{req_valid, req, token_valid, token, err_event, ecc_count, inject_done};

  // Per-job checks
  logic [NUM_JOB_SLOTS-1:0] record_once;
  logic [NUM_JOB_SLOTS-1:0] record_owed;
  logic [NUM_JOB_SLOTS-1:0] record_out;
  logic [NUM_JOB_SLOTS-1:0] abort_open;
  logic [NUM_JOB_SLOTS-1:0] abort_taken;
  logic [NUM_JOB_SLOTS-1:0] end_kept;
  logic [NUM_JOB_SLOTS-1:0] outcome;

  always_comb begin
    for (int job = 0; job < NUM_JOB_SLOTS; job++) begin
      record_once[job] = !record_load[job] || live_r[job] && ended_r[job] && !recorded_r[job];
      record_owed[job] = !live_r[job] || !ended_r[job] || recorded_r[job] || u_dut.record_r[job];
      record_out[job] = !(u_dut.eoj && int'(u_dut.eoj_job) == job) || !ended_r[job]
          || recorded_r[job] && !(u_dut.err_valid_r && int'(u_dut.err_job_r) == job);
      abort_open[job] = !(u_dut.end_set[job] && u_dut.end_sel[job].reason == ERR_ABORTED)
          || 32'(closed_r[job]) + 32'(closing[job]) < 32'(ctx_r[job].num_bags);
      abort_taken[job] = !(i_abort_valid && int'(i_abort_slot) == job && live_r[job]
          && !ended_r[job] && !rejected_r[job]
          && 32'(closed_r[job]) + 32'(closing[job]) < 32'(ctx_r[job].num_bags))
          || u_dut.end_set[job] && u_dut.end_sel[job].reason == ERR_ABORTED;
      end_kept[job] = !u_dut.end_set[job] || live_r[job] && !ended_r[job] && !rejected_r[job];
      outcome[job] = !eoj_seen_r[job] || u_dut.job_end_r[job] == expected_end[job];
    end
  end

  logic [5:1] end_legal;

  always_comb begin
    for (int source = 1; source < 6; source++) begin
      end_legal[source] = !u_dut.end_req[source].valid || u_dut.active_r[u_dut.end_req[source].job]
          && u_dut.end_req[source].reason != ERR_NONE
          && u_dut.end_req[source].reason != ERR_ABORTED
          && !(u_dut.eoj && u_dut.eoj_job == u_dut.end_req[source].job);
    end
  end

`ifdef FORMAL
  logic first_cycle_r = 1'b1;

  always_ff @(posedge i_clk) begin
    first_cycle_r <= 1'b0;
  end

  // Contract: nh_qmgr dispatches only into a slot nh_csr is done with and a
  // dispatch rejection has a reason. The answers of the control reads are cut
  // like the units, so a failed read is one more source of end requests. The
  // cut units read for and ask to end only live jobs, for a reason of their
  // own and never in the cycle of the job's end. The window closes at most the job's bags,
  // each once, and sends the end of a job once it is quiet and, unless it
  // ended early, after its last bag.
  always_comb begin
    if (first_cycle_r) begin
      m_reset_first : assume (!i_rst_n);
    end
    if (i_rst_n) begin
      m_dispatch_free :
      assume (!dispatch_valid_r || !u_dut.active_r[dispatch_r.slot] && !live_r[dispatch_r.slot]);
      m_dispatch_reason : assume (!dispatch_valid_r || !dispatch_r.reject
          || dispatch_r.reason != ERR_NONE && dispatch_r.reason != ERR_ABORTED);
      m_read_live :
      assume (!u_dut.commit || u_dut.active_r[u_dut.chosen.job]
          && !(u_dut.eoj && u_dut.eoj_job == u_dut.chosen.job));
      m_end_reason : assume (end_legal == '1);
      m_close :
      assume (!u_dut.bag_closed || live_r[u_dut.bag_closed_job]
          && closed_r[u_dut.bag_closed_job] < (BAG_W + 1)'(ctx_r[u_dut.bag_closed_job].num_bags));
      m_eoj :
      assume (!u_dut.eoj || u_dut.active_r[u_dut.eoj_job] && u_dut.job_quiet[u_dut.eoj_job]
          && !(u_dut.bag_closed && u_dut.bag_closed_job == u_dut.eoj_job)
          && (u_dut.ending_r[u_dut.eoj_job]
              || closed_r[u_dut.eoj_job] == (BAG_W + 1)'(ctx_r[u_dut.eoj_job].num_bags)));
    end
  end

  // Helpers: the unit's job state against the harness record
  logic [NUM_JOB_SLOTS-1:0] h_job_ok;
  always_comb begin
    for (int job = 0; job < NUM_JOB_SLOTS; job++) begin
      h_job_ok[job] = u_dut.active_r[job] == live_r[job]
          && (!live_r[job] || u_dut.ending_r[job] == (rejected_r[job] || ended_r[job])
              && u_dut.closed_r[job] == closed_r[job]
              && u_dut.end_reason_r[job] == (rejected_r[job] ? reject_reason_r[job]
                  : ended_r[job] ? first_reason_r[job] : ERR_NONE)
              && u_dut.end_pos_r[job] == (ended_r[job] ? first_pos_r[job] : '0)
              && !(rejected_r[job] && ended_r[job]))
          && u_dut.record_r[job] == (live_r[job] && ended_r[job] && !recorded_r[job])
          && (!recorded_r[job] || ended_r[job])
          && (!rejected_r[job] || reject_reason_r[job] != ERR_NONE
              && reject_reason_r[job] != ERR_ABORTED)
          && (!ended_r[job] || first_reason_r[job] != ERR_NONE)
          && (!(u_dut.err_valid_r && int'(u_dut.err_job_r) == job) || live_r[job] && recorded_r[job]);
    end
  end

  always_comb begin
    if (i_rst_n && !first_cycle_r) begin
      a_record_once : assert (record_once == '1);
      a_record_owed : assert (record_owed == '1);
      a_record_out : assert (record_out == '1);
      a_abort_open : assert (abort_open == '1);
      a_abort_taken : assert (abort_taken == '1);
      a_end_kept : assert (end_kept == '1);
      a_outcome : assert (outcome == '1);
      h_job : assert (h_job_ok == '1 && (eoj_seen_r & live_r) == '0);
      a_record_fields :
      assert (!u_dut.err_load || u_dut.end_reason_r[u_dut.record_job]
          == first_reason_r[u_dut.record_job]
          && u_dut.end_pos_r[u_dut.record_job] == first_pos_r[u_dut.record_job]);
    end
  end

  always_comb begin
    c_abort_early : cover (i_rst_n && u_dut.end_set[0] && u_dut.end_sel[0].reason == ERR_ABORTED
        && closed_r[0] == '0);
    c_abort_late : cover (i_rst_n && u_dut.end_set[1] && u_dut.end_sel[1].reason == ERR_ABORTED
        && closed_r[1] == (BAG_W + 1)'(ctx_r[1].num_bags) - 1'b1 && closed_r[1] != '0);
    c_two_ends : cover (i_rst_n && i_abort_valid && live_r[i_abort_slot] && ended_r[i_abort_slot]
        && !rejected_r[i_abort_slot]);
    c_eoj_record : cover (i_rst_n && eoj_seen_r[2] && recorded_r[2] && !live_r[2]);

    // Base faults: a failed base read and an uncorrectable base word each end
    // a delta job, and a later fault of the same job changes nothing
    c_base_read : cover (i_rst_n && u_dut.end_set[1] && u_dut.end_req[1].valid
        && u_dut.end_req[1].job == JOB_SLOT_W'(1) && u_dut.u_reads.rsp_tag.kind == KIND_BASE
        && ctx_r[1].delta);
    c_base_word : cover (i_rst_n && u_dut.end_set[3] && u_dut.end_req[5].valid
        && u_dut.end_req[5].job == JOB_SLOT_W'(3) && ctx_r[3].delta);
    c_base_twice : cover (i_rst_n && u_dut.end_req[5].valid && ended_r[u_dut.end_req[5].job]
        && first_reason_r[u_dut.end_req[5].job] == ERR_CSR_READ);
  end
`else
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge i_clk) reset_seen <= reset_seen || !i_rst_n;

  // In simulation the passes and the window run as they are, so these
  // assumptions of the proof are checked against them
  m_dispatch_free :
  assume property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      dispatch_valid_r |-> !u_dut.active_r[dispatch_r.slot] && !live_r[dispatch_r.slot])
  else $error("nh_fv_csrjob: dispatch into slot %0d, which still runs a job", dispatch_r.slot);

  m_read_live :
  assume property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      u_dut.commit |-> u_dut.active_r[u_dut.chosen.job]
      && !(u_dut.eoj && u_dut.eoj_job == u_dut.chosen.job))
  else $error("nh_fv_csrjob: read for slot %0d, which has no job or ends now", u_dut.chosen.job);

  m_end_reason :
  assume property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen) end_legal == '1)
  else $error("nh_fv_csrjob: end request for a job that has no job, ends now or without a reason");

  m_close :
  assume property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      u_dut.bag_closed |-> live_r[u_dut.bag_closed_job]
      && closed_r[u_dut.bag_closed_job] < (BAG_W + 1)'(ctx_r[u_dut.bag_closed_job].num_bags))
  else $error("nh_fv_csrjob: more bags closed than slot %0d has", u_dut.bag_closed_job);

  m_eoj :
  assume property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      u_dut.eoj |-> u_dut.active_r[u_dut.eoj_job] && u_dut.job_quiet[u_dut.eoj_job]
      && !(u_dut.bag_closed && u_dut.bag_closed_job == u_dut.eoj_job)
      && (u_dut.ending_r[u_dut.eoj_job]
          || closed_r[u_dut.eoj_job] == (BAG_W + 1)'(ctx_r[u_dut.eoj_job].num_bags)))
  else $error("nh_fv_csrjob: end of job for slot %0d before it was quiet or had all its bags",
              u_dut.eoj_job);

  a_record_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen) record_once == '1)
  else $error("nh_fv_csrjob: error record for a job that did not end early, or a second one");

  a_record_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen) record_owed == '1)
  else $error("nh_fv_csrjob: job ended early with no error record owed");

  a_record_out :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      u_dut.eoj && ended_r[u_dut.eoj_job] |-> recorded_r[u_dut.eoj_job]
      && !(u_dut.err_valid_r && u_dut.err_job_r == u_dut.eoj_job))
  else $error("nh_fv_csrjob: end of job for slot %0d before its error record left", u_dut.eoj_job);

  // j < B: an abort ends the job only while one of its bags has not closed
  a_abort_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen) abort_open == '1)
  else $error("nh_fv_csrjob: abort took effect after every bag had closed");

  a_abort_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen) abort_taken == '1)
  else $error("nh_fv_csrjob: abort of slot %0d dropped with a bag still open", i_abort_slot);

  a_end_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen) end_kept == '1)
  else $error("nh_fv_csrjob: a second end took the place of a job's first");

  a_outcome :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      u_dut.eoj |=> u_dut.job_end_r[$past(u_dut.eoj_job)] == expected_end[$past(u_dut.eoj_job)])
  else $error("nh_fv_csrjob: outcome of the job of slot %0d differs from its first end",
              $past(u_dut.eoj_job));

  a_record_fields :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      u_dut.err_load |-> u_dut.end_reason_r[u_dut.record_job] == first_reason_r[u_dut.record_job]
      && u_dut.end_pos_r[u_dut.record_job] == first_pos_r[u_dut.record_job])
  else $error("nh_fv_csrjob: error record of slot %0d with another cause than its first",
              u_dut.record_job);
`endif

endmodule
