// Formal harness for nh_out at full size. It keeps its own record of every
// write ID and every job, fed by the ports and by the unit's own allocate,
// response and retire events, and checks that an ID has one owner, that every
// burst ends exactly once, that a job is done once and only when nothing of it
// is left, and that no burst crosses 4 KiB. Jobs may be UPDATEs, whose
// training rows go to their table's rows and never to the stream.
module nh_fv_out
  import nh_pkg::*;
#(
    // Which checks run. The ID and job checks also fix every output stride at
    // 4 KiB, which keeps the row address multiplier out of the solver.
    parameter bit CHECK_BURSTS = 1'b1,
    parameter bit CHECK_JOBS   = 1'b1,
    parameter bit CHECK_RESET  = 1'b1,
    parameter bit STRIDE_FIXED = 1'b0
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [OUT_ID_W-1:0] i_track_id,

    input job_ctx_t [NUM_JOB_SLOTS-1:0] i_job_ctx,

    input logic                  i_out_valid,
    input logic [JOB_SLOT_W-1:0] i_out_job_slot,
    input logic [     BAG_W-1:0] i_out_bag,
    input logic [ ROW_NUM_W-1:0] i_out_row,
    input logic                  i_out_eoj,
    input logic                  i_out_poison,

    input logic                i_m_out_awready,
    input logic                i_m_out_wready,
    input logic                i_m_out_bvalid,
    input logic [OUT_ID_W-1:0] i_m_out_bid,
    input logic [         1:0] i_m_out_bresp,
    input logic                i_m_axis_tready,
    input logic [  WDOG_W-1:0] i_wdog_out,
    input logic                i_err_ready
);

  localparam int NUM_TXN = 1 << OUT_TXN_W;
  localparam int LINE_BYTES = OUT_STRB_W;
  localparam int ROW_BEATS_W = 6;
  localparam int IN_FLIGHT_W = 8;
  localparam int AGE_W = WDOG_W + 1;
  // Spec window for a retirement: the limit, eight cycles, and the others expired first
  localparam int RETIRE_SLACK = 8 + NUM_TXN;
  localparam int DONE_WAIT = NUM_JOB_SLOTS;
  localparam logic [OUT_STRIDE_W-1:0] FIXED_STRIDE = OUT_STRIDE_W'(4096);

  job_ctx_t [NUM_JOB_SLOTS-1:0] job_ctx;

  always_comb begin
    job_ctx = i_job_ctx;
    if (STRIDE_FIXED) begin
      for (int job = 0; job < NUM_JOB_SLOTS; job++) begin
        job_ctx[job].out_stride   = FIXED_STRIDE;
        job_ctx[job].tdesc.stride = STRIDE_W'(FIXED_STRIDE);
      end
    end
  end

  // Input beats, well formed: numbered from 0 with the last flag on the row's
  // final beat and keep set on the row's bytes, data left at zero
  logic      [ROW_BEATS_W-1:0] next_beat_r;
  logic      [           11:0] row_bytes;
  logic      [ROW_BEATS_W-1:0] row_beats;
  logic                        row_last;
  logic      [           11:0] bytes_left;
  out_beat_t                   out_beat;
  job_ctx_t                    in_ctx;

  assign in_ctx = job_ctx[i_out_job_slot];
  assign row_bytes = in_ctx.update ? (12'(in_ctx.tdesc.dim) << 2) + 12'd4
      : 12'(in_ctx.tdesc.dim) * 12'(out_elem_bytes(
      in_ctx.out_fmt
  ));
  assign row_beats = ROW_BEATS_W'((row_bytes + 12'(LINE_BYTES - 1)) >> 6);
  assign row_last = next_beat_r == row_beats - 1'b1;
  assign bytes_left = row_bytes - (12'(next_beat_r) << 6);

  always_comb begin
    out_beat          = '0;
    out_beat.beat     = OUT_BEAT_W'(next_beat_r);
    out_beat.last     = !i_out_eoj && row_last;
    out_beat.keep     = (i_out_eoj || !row_last) ? '1 : ~('1 << bytes_left[6:0]);
    out_beat.job_slot = i_out_job_slot;
    out_beat.bag      = i_out_bag;
    out_beat.row      = i_out_row;
    out_beat.poison   = i_out_poison;
    out_beat.eoj      = i_out_eoj;
    if (!i_out_eoj && row_last && bytes_left[6:0] == 7'd64) begin
      out_beat.keep = '1;
    end
  end

  logic                        out_ready;
  logic                        awvalid;
  logic       [  OUT_ID_W-1:0] awid;
  logic       [    ADDR_W-1:0] awaddr;
  logic       [           7:0] awlen;
  logic       [           2:0] awsize;
  logic       [           1:0] awburst;
  logic                        wvalid;
  logic       [OUT_DATA_W-1:0] wdata;
  logic       [OUT_STRB_W-1:0] wstrb;
  logic                        wlast;
  logic                        bready;
  logic                        tvalid;
  logic       [OUT_DATA_W-1:0] tdata;
  logic       [OUT_STRB_W-1:0] tkeep;
  logic                        tlast;
  logic       [   TUSER_W-1:0] tuser;
  logic                        done_valid;
  job_done_t                   done;
  logic                        err_valid;
  err_event_t                  err_event;

  nh_out u_dut (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_job_ctx       (job_ctx),
      .i_out_valid     (i_out_valid),
      .o_out_ready     (out_ready),
      .i_out           (out_beat),
      .o_m_out_awvalid (awvalid),
      .i_m_out_awready (i_m_out_awready),
      .o_m_out_awid    (awid),
      .o_m_out_awaddr  (awaddr),
      .o_m_out_awlen   (awlen),
      .o_m_out_awsize  (awsize),
      .o_m_out_awburst (awburst),
      .o_m_out_wvalid  (wvalid),
      .i_m_out_wready  (i_m_out_wready),
      .o_m_out_wdata   (wdata),
      .o_m_out_wstrb   (wstrb),
      .o_m_out_wlast   (wlast),
      .i_m_out_bvalid  (i_m_out_bvalid),
      .o_m_out_bready  (bready),
      .i_m_out_bid     (i_m_out_bid),
      .i_m_out_bresp   (i_m_out_bresp),
      .o_m_axis_tvalid (tvalid),
      .i_m_axis_tready (i_m_axis_tready),
      .o_m_axis_tdata  (tdata),
      .o_m_axis_tkeep  (tkeep),
      .o_m_axis_tlast  (tlast),
      .o_m_axis_tuser  (tuser),
      .i_wdog_out      (i_wdog_out),
      .o_job_done_valid(done_valid),
      .o_job_done      (done),
      .o_err_valid     (err_valid),
      .i_err_ready     (i_err_ready),
      .o_err_event     (err_event)
  );

  logic in_fire;
  logic aw_fire;
  logic b_fire;
  logic t_fire;

  assign in_fire = i_out_valid && out_ready;
  assign aw_fire = awvalid && i_m_out_awready;
  assign b_fire  = i_m_out_bvalid && bready;
  assign t_fire  = tvalid && i_m_axis_tready;

  logic [JOB_SLOT_W-1:0] row_job_r;
  logic [     BAG_W-1:0] row_bag_r;
  logic [ ROW_NUM_W-1:0] row_row_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_beat_r <= '0;
    end else if (in_fire && !i_out_eoj) begin
      next_beat_r <= row_last ? '0 : next_beat_r + 1'b1;
    end
    if (in_fire && next_beat_r == '0) begin
      row_job_r <= i_out_job_slot;
      row_bag_r <= i_out_bag;
      row_row_r <= i_out_row;
    end
  end

  // Events inside the unit: a burst takes an ID, a response ends one, or the
  // watchdog retires one
  logic                  take;
  logic [ OUT_TXN_W-1:0] take_txn;
  logic [JOB_SLOT_W-1:0] take_job;
  logic                  answer;
  logic [ OUT_TXN_W-1:0] answer_txn;
  logic                  retire;
  logic [ OUT_TXN_W-1:0] retire_txn;
  logic                  head_take;
  logic [JOB_SLOT_W-1:0] head_job;
  logic                  stream_push;

  assign take        = u_dut.txn_take;
  assign take_txn    = u_dut.txn_alloc;
  assign take_job    = u_dut.emit_job;
  assign answer      = u_dut.b_fire && u_dut.b_match;
  assign answer_txn  = u_dut.b_slot;
  assign retire      = u_dut.expire_take;
  assign retire_txn  = u_dut.expire_idx;
  assign head_take   = u_dut.pipe_valid_r[2] && u_dut.head_take;
  assign head_job    = u_dut.head.beat.job_slot;
  assign stream_push = u_dut.axis_push;

  // Own record of the write IDs
  logic [  NUM_TXN-1:0]                 busy_r;
  logic [  NUM_TXN-1:0][ OUT_GEN_W-1:0] gen_r;
  logic [  NUM_TXN-1:0][JOB_SLOT_W-1:0] owner_r;
  logic [  NUM_TXN-1:0][     AGE_W-1:0] age_r;
  logic [OUT_TXN_W-1:0]                 b_txn;
  logic [OUT_GEN_W-1:0]                 b_gen;

  assign b_txn = i_m_out_bid[OUT_TXN_W-1:0];
  assign b_gen = i_m_out_bid[OUT_ID_W-1:OUT_TXN_W];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= '0;
      gen_r  <= '0;
      age_r  <= '0;
    end else begin
      for (int txn = 0; txn < NUM_TXN; txn++) begin
        if (busy_r[txn] && age_r[txn] != '1) begin
          age_r[txn] <= age_r[txn] + 1'b1;
        end
      end
      if (take) begin
        busy_r[take_txn] <= 1'b1;
        age_r[take_txn]  <= '0;
      end
      if (answer) begin
        busy_r[answer_txn] <= 1'b0;
      end
      if (retire) begin
        busy_r[retire_txn] <= 1'b0;
        gen_r[retire_txn]  <= gen_r[retire_txn] + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      owner_r[take_txn] <= take_job;
    end
  end

  // The tracked ID as the memory sees it: sent on AW and not yet answered
  logic track_out_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      track_out_r <= 1'b0;
    end else if (aw_fire && awid == i_track_id) begin
      track_out_r <= 1'b1;
    end else if (b_fire && i_m_out_bid == i_track_id) begin
      track_out_r <= 1'b0;
    end
  end

  // AWs first presented, against W bursts sent. A burst retired while its AW
  // was queued is never presented, and data goes out only for a presented AW.
  // Only the tracked ID's response waits for its AW, so the first check
  // follows that ID.
  logic                aw_held_r;
  logic                aw_new;
  logic                aw_live;
  logic [         7:0] aw_shown_r;
  logic [         7:0] w_bursts_r;

  assign aw_new  = awvalid && !aw_held_r;
  assign aw_live = busy_r[awid[OUT_TXN_W-1:0]] && gen_r[awid[OUT_TXN_W-1:0]] == awid[OUT_ID_W-1:OUT_TXN_W];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_held_r  <= 1'b0;
      aw_shown_r <= '0;
      w_bursts_r <= '0;
    end else begin
      aw_held_r  <= awvalid && !i_m_out_awready;
      aw_shown_r <= aw_shown_r + 8'(aw_new);
      w_bursts_r <= w_bursts_r + 8'(wvalid && i_m_out_wready && wlast);
    end
  end

  // Own record of the jobs
  logic [NUM_JOB_SLOTS-1:0]                  eoj_pending_r;
  logic [NUM_JOB_SLOTS-1:0][IN_FLIGHT_W-1:0] in_pipe_r;
  logic [NUM_JOB_SLOTS-1:0][IN_FLIGHT_W-1:0] in_stream_r;
  logic [NUM_JOB_SLOTS-1:0]                  job_left;
  logic [NUM_JOB_SLOTS-1:0]                  job_bursts;
  logic [NUM_JOB_SLOTS-1:0][            2:0] done_wait_r;
  logic [   JOB_SLOT_W-1:0]                  stream_job;

  // The stream names a job only by its tag, so every slot gets its own tag
  assign stream_job = JOB_SLOT_W'(tuser[3+:JOB_TAG_W]);

  always_comb begin
    for (int job = 0; job < NUM_JOB_SLOTS; job++) begin
      job_bursts[job] = 1'b0;
      for (int txn = 0; txn < NUM_TXN; txn++) begin
        if (busy_r[txn] && int'(owner_r[txn]) == job) begin
          job_bursts[job] = 1'b1;
        end
      end
      job_left[job] = in_pipe_r[job] != '0 || in_stream_r[job] != '0 || job_bursts[job]
          || (u_dut.flush_pending_r && int'(u_dut.flush_job_r) == job);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      eoj_pending_r <= '0;
      in_pipe_r     <= '0;
      in_stream_r   <= '0;
      done_wait_r   <= '0;
    end else begin
      for (int job = 0; job < NUM_JOB_SLOTS; job++) begin
        in_pipe_r[job] <= in_pipe_r[job]
            + IN_FLIGHT_W'(in_fire && int'(i_out_job_slot) == job)
            - IN_FLIGHT_W'(head_take && int'(head_job) == job);
        in_stream_r[job] <= in_stream_r[job]
            + IN_FLIGHT_W'(stream_push && int'(head_job) == job)
            - IN_FLIGHT_W'(t_fire && int'(stream_job) == job);
        if (in_fire && i_out_eoj && int'(i_out_job_slot) == job) begin
          eoj_pending_r[job] <= 1'b1;
        end else if (done_valid && int'(done.slot) == job) begin
          eoj_pending_r[job] <= 1'b0;
        end
        if (!eoj_pending_r[job] || job_left[job] || (done_valid && int'(done.slot) == job)) begin
          done_wait_r[job] <= '0;
        end else if (done_wait_r[job] != '1) begin
          done_wait_r[job] <= done_wait_r[job] + 1'b1;
        end
      end
    end
  end

  // Error port and input as they stood in the last cycle
  logic [           2:0] err_wait_r;
  logic                  in_waiting_r;
  logic [JOB_SLOT_W-1:0] in_job_r;
  logic [     BAG_W-1:0] in_bag_r;
  logic [ ROW_NUM_W-1:0] in_row_r;
  logic                  in_eoj_r;
  logic                  in_poison_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !err_valid || i_err_ready) begin
      err_wait_r <= '0;
    end else if (err_wait_r != '1) begin
      err_wait_r <= err_wait_r + 1'b1;
    end
    if (!i_rst_n) begin
      in_waiting_r <= 1'b0;
    end else begin
      in_waiting_r <= i_out_valid && !out_ready;
    end
    in_job_r    <= i_out_job_slot;
    in_bag_r    <= i_out_bag;
    in_row_r    <= i_out_row;
    in_eoj_r    <= i_out_eoj;
    in_poison_r <= i_out_poison;
  end

  // Set until the first clock edge, before which the state means nothing, and
  // whether the last edge saw the reset
  logic first_r = 1'b1;
  logic in_reset_r;

  always_ff @(posedge i_clk) begin
    first_r    <= 1'b0;
    in_reset_r <= !i_rst_n;
  end

  logic unused_outputs;
  assign unused_outputs = ^{awsize, awburst, wvalid, wdata, wstrb, wlast, tdata, tkeep, tlast,
      err_event, i_m_out_bresp};

`ifdef FORMAL
  job_ctx_t [NUM_JOB_SLOTS-1:0] ctx_r;
  logic     [     OUT_ID_W-1:0] track_id_r;
  logic     [       WDOG_W-1:0] wdog_r;

  always_ff @(posedge i_clk) begin
    ctx_r      <= i_job_ctx;
    track_id_r <= i_track_id;
    wdog_r     <= i_wdog_out;
  end

  // Interface contract. Job settings, the tracked ID and the watchdog limit
  // hold. The limit is kept below 8, far under the register's floor of 64, so
  // that retirements fall inside the proof depth; the logic is the same for
  // every limit. Output rows stay below 2^48 because the base and the stride
  // leave their top bits clear.
  always_comb begin
    if (first_r) begin
      m_reset_first : assume (!i_rst_n);
    end else begin
      m_fixed : assume (i_job_ctx == ctx_r && i_track_id == track_id_r && i_wdog_out == wdog_r);
    end
    m_wdog : assume (i_wdog_out != '0 && i_wdog_out < WDOG_W'(8));
    if (i_rst_n) begin
      if (in_waiting_r) begin
        m_in_hold :
        assume (i_out_valid && i_out_job_slot == in_job_r && i_out_bag == in_bag_r
            && i_out_row == in_row_r && i_out_eoj == in_eoj_r && i_out_poison == in_poison_r);
      end
      if (i_out_valid) begin
        m_in_job :
        assume (!eoj_pending_r[i_out_job_slot] && !i_out_row[ROW_NUM_W-1] && (next_beat_r == '0
            || (!i_out_eoj && i_out_job_slot == row_job_r && i_out_bag == row_bag_r
            && i_out_row == row_row_r)));
      end
      if (i_m_out_bvalid && i_m_out_bid == i_track_id) begin
        m_b_sent : assume (track_out_r);
      end
      m_err_ready : assume (int'(err_wait_r) < 7);
    end
  end

  for (genvar job = 0; job < NUM_JOB_SLOTS; job++) begin : g_ctx
    always_comb begin
      m_ctx :
      assume (i_job_ctx[job].tag == JOB_TAG_W'(job)
          && i_job_ctx[job].tdesc.dim >= DIM_W'(DIM_MIN)
          && i_job_ctx[job].tdesc.dim <= DIM_W'(DIM_MAX)
          && i_job_ctx[job].tdesc.dim[1:0] == 2'b00
          && i_job_ctx[job].out_fmt != out_fmt_e'(2'd3)
          && i_job_ctx[job].out_base[1:0] == 2'b00 && !i_job_ctx[job].out_base[ADDR_W-1]
          && i_job_ctx[job].out_stride[1:0] == 2'b00 && !i_job_ctx[job].out_stride[OUT_STRIDE_W-1]
          && i_job_ctx[job].tdesc.base[1:0] == 2'b00 && !i_job_ctx[job].tdesc.base[ADDR_W-1]
          && i_job_ctx[job].tdesc.stride[1:0] == 2'b00);
    end
  end

  // Properties
  always_comb begin
    if (i_rst_n) begin
      if (CHECK_JOBS && take) begin
        a_id_free : assert (!busy_r[take_txn]);
      end
      if (CHECK_JOBS && aw_fire && awid == i_track_id) begin
        a_id_once : assert (!track_out_r);
      end
      if (CHECK_JOBS && u_dut.b_fire) begin
        a_answer_match : assert (u_dut.b_match == (busy_r[b_txn] && gen_r[b_txn] == b_gen));
      end
      if (CHECK_JOBS && retire) begin
        a_retire_busy : assert (busy_r[retire_txn]);
      end
      if (CHECK_JOBS && t_fire) begin
        a_train_no_stream : assert (!job_ctx[stream_job].update);
      end
      if (CHECK_JOBS && aw_new && awid == i_track_id) begin
        a_aw_live : assert (aw_live);
      end
      if (CHECK_JOBS && wvalid) begin
        a_w_after_aw : assert (aw_shown_r + 8'(aw_new) != w_bursts_r);
      end
      if (CHECK_BURSTS && awvalid) begin
        a_burst_4k :
        assert (awlen < 8'd16 && 13'(awaddr[11:0]) + ((13'(awlen) + 13'd1) << 6) <= 13'h1000);
      end
    end
  end

  // No port offers a transfer from the first clock edge in reset until the
  // reset ends
  always_comb begin
    if (CHECK_RESET && !first_r && in_reset_r && !i_rst_n) begin
      a_reset_quiet :
      assert (!awvalid && !wvalid && !tvalid && !done_valid && !out_ready && !bready);
    end
  end

  for (genvar txn = 0; txn < NUM_TXN; txn++) begin : g_txn
    always_comb begin
      if (CHECK_JOBS && i_rst_n && busy_r[txn]) begin
        a_retire_bound : assert (age_r[txn] <= AGE_W'(i_wdog_out) + AGE_W'(RETIRE_SLACK));
      end
    end
  end

  for (genvar job = 0; job < NUM_JOB_SLOTS; job++) begin : g_job
    always_comb begin
      if (CHECK_JOBS && i_rst_n && done_valid && int'(done.slot) == job) begin
        a_done : assert (eoj_pending_r[job] && !job_left[job]);
      end
      if (CHECK_JOBS && i_rst_n) begin
        a_done_progress : assert (int'(done_wait_r[job]) < DONE_WAIT);
      end
    end
  end

  always_comb begin
    c_done_after_burst : cover (i_rst_n && done_valid && answer);
    c_retire : cover (i_rst_n && retire && take);
    c_queued_dropped :
    cover (i_rst_n && u_dut.aw_queue_pop && !u_dut.aw_queue_live && awvalid);
    c_train_burst : cover (i_rst_n && take && job_ctx[take_job].update);
  end
`else
  m_in_hold :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
      i_out_valid && !out_ready |=> i_out_valid && $stable(
      {i_out_job_slot, i_out_bag, i_out_row, i_out_eoj, i_out_poison}
  ))
  else $error("nh_fv_out: input beat dropped while waiting");

  m_err_ready :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) not ((err_valid && !i_err_ready) [* 7]))
  else $error("nh_fv_out: error port held off for 7 cycles");

  a_id_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> !busy_r[take_txn])
  else $error("nh_fv_out: write ID %0d taken while busy", take_txn);

  a_id_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      aw_fire && awid == i_track_id |-> !track_out_r)
  else $error("nh_fv_out: ID %h sent twice without a response", awid);

  a_answer_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      u_dut.b_fire |-> u_dut.b_match == (busy_r[b_txn] && gen_r[b_txn] == b_gen))
  else $error("nh_fv_out: response %h matched wrongly", i_m_out_bid);

  a_aw_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      aw_new && awid == i_track_id |-> aw_live)
  else $error("nh_fv_out: AW %h presented after its burst was retired", awid);

  a_w_after_aw :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wvalid |-> aw_shown_r + 8'(aw_new) != w_bursts_r)
  else $error("nh_fv_out: write data offered for a burst whose AW was never presented");

  a_retire_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) retire |-> busy_r[retire_txn])
  else $error("nh_fv_out: idle ID %0d retired", retire_txn);

  a_reset_quiet :
  assert property (@(posedge i_clk)
      !first_r && in_reset_r && !i_rst_n |-> !awvalid && !wvalid && !tvalid && !done_valid && !out_ready && !bready)
  else $error("nh_fv_out: a port offers a transfer in reset");

  a_train_no_stream :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) t_fire |-> !job_ctx[stream_job].update)
  else $error("nh_fv_out: training row of job %0d on the stream", stream_job);

  a_burst_4k :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      awvalid |-> awlen < 8'd16 && 13'(awaddr[11:0]) + ((13'(awlen) + 13'd1) << 6) <= 13'h1000)
  else $error("nh_fv_out: burst at %h of %0d beats crosses 4 KiB", awaddr, awlen + 1);

  for (genvar txn = 0; txn < NUM_TXN; txn++) begin : g_txn
    a_retire_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        busy_r[txn] |-> age_r[txn] <= AGE_W'(i_wdog_out) + AGE_W'(RETIRE_SLACK))
    else $error("nh_fv_out: ID %0d still busy at age %0d", txn, age_r[txn]);
  end

  for (genvar job = 0; job < NUM_JOB_SLOTS; job++) begin : g_job
    logic done_here;
    logic eoj_here;

    assign done_here = done_valid && int'(done.slot) == job;
    assign eoj_here  = in_fire && i_out_eoj && int'(i_out_job_slot) == job;

    a_done :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        done_here |-> eoj_pending_r[job] && !job_left[job])
    else $error("nh_fv_out: job %0d done with work left", job);

    a_done_once :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        done_here |=> !done_here until eoj_here)
    else $error("nh_fv_out: job %0d done twice for one end of job", job);

    a_done_progress :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        eoj_pending_r[job] && !job_left[job] |-> ##[0:DONE_WAIT-1] done_here)
    else $error("nh_fv_out: job %0d not done within %0d cycles", job, DONE_WAIT);
  end
`endif

endmodule
