// Output stage: strided rows on the AXI4 write master, or packets on the stream
//
// Beats arrive packed from byte 0 of each row. For memory rows we compute the
// row address (OUT_BASE + bag x OUT_STRIDE) in a three-stage pipeline, then
// shift each beat to the row's offset in its 64-byte line, carrying the tail
// of the previous beat, and cut bursts at 1 KiB so none crosses 4 KiB. Every
// burst takes one of 32 write slots (nh_out_txn), and a job is done once its
// end-of-job beat has passed and all its bursts answered. A burst retired
// while its address still waits in the AW queue is dropped there, with its
// data, so it never reaches the bus. An UPDATE's training
// rows go back into the trained table at base + row x STRIDE, and a poisoned
// one is dropped here without a write.
module nh_out
  import nh_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Jobs
    input job_ctx_t [NUM_JOB_SLOTS-1:0] i_job_ctx,

    // Output beats
    input  logic      i_out_valid,
    output logic      o_out_ready,
    input  out_beat_t i_out,

    // Output write master
    output logic                  o_m_out_awvalid,
    input  logic                  i_m_out_awready,
    output logic [  OUT_ID_W-1:0] o_m_out_awid,
    output logic [    ADDR_W-1:0] o_m_out_awaddr,
    output logic [           7:0] o_m_out_awlen,
    output logic [           2:0] o_m_out_awsize,
    output logic [           1:0] o_m_out_awburst,
    output logic                  o_m_out_wvalid,
    input  logic                  i_m_out_wready,
    output logic [OUT_DATA_W-1:0] o_m_out_wdata,
    output logic [OUT_STRB_W-1:0] o_m_out_wstrb,
    output logic                  o_m_out_wlast,
    input  logic                  i_m_out_bvalid,
    output logic                  o_m_out_bready,
    input  logic [  OUT_ID_W-1:0] i_m_out_bid,
    input  logic [           1:0] i_m_out_bresp,

    // Output stream
    output logic                  o_m_axis_tvalid,
    input  logic                  i_m_axis_tready,
    output logic [OUT_DATA_W-1:0] o_m_axis_tdata,
    output logic [OUT_STRB_W-1:0] o_m_axis_tkeep,
    output logic                  o_m_axis_tlast,
    output logic [   TUSER_W-1:0] o_m_axis_tuser,

    input logic [WDOG_W-1:0] i_wdog_out,

    // Job done
    output logic      o_job_done_valid,
    output job_done_t o_job_done,

    // Errors
    output logic       o_err_valid,
    input  logic       i_err_ready,
    output err_event_t o_err_event
);

  localparam int PIPE = 3;
  localparam int AW_FIFO_DEPTH = 4;
  localparam int W_FIFO_DEPTH = 6;
  localparam int PLAN_DEPTH = W_FIFO_DEPTH + 2;
  localparam int LINE_BYTES = OUT_STRB_W;
  localparam int OFFSET_W = 6;
  localparam int ROW_BEATS_W = 6;

  typedef struct packed {
    out_beat_t beat;
    dest_e dest;
    logic drop;
  } pipe_t;

  typedef struct packed {
    logic [OUT_ID_W-1:0] id;
    logic [ADDR_W-1:0] addr;
    logic [7:0] len;
  } aw_t;

  typedef struct packed {
    logic [OUT_DATA_W-1:0] data;
    logic [OUT_STRB_W-1:0] strb;
    logic last;
  } w_t;

  typedef struct packed {
    logic [OUT_DATA_W-1:0] data;
    logic [OUT_STRB_W-1:0] keep;
    logic last;
    logic [TUSER_W-1:0] user;
    logic [JOB_SLOT_W-1:0] job_slot;
  } axis_t;

  // Row placement per job slot
  logic [NUM_JOB_SLOTS-1:0] slot_train;
  dest_e [NUM_JOB_SLOTS-1:0] slot_dest;
  logic [NUM_JOB_SLOTS-1:0][ADDR_W-1:0] slot_base;
  logic [NUM_JOB_SLOTS-1:0][15:0] slot_stride_lo;
  logic [NUM_JOB_SLOTS-1:0][15:0] slot_stride_hi;
  logic [NUM_JOB_SLOTS-1:0][11:0] slot_row_bytes;

  // Address pipeline
  logic [PIPE-1:0] pipe_valid_r;
  pipe_t [PIPE-1:0] pipe_r;
  logic [31:0] product_lo_r;
  logic [31:0] product_hi_r;
  logic [ADDR_W-1:0] partial_r;
  logic [31:0] partial_hi_r;
  logic [ADDR_W-1:0] row_addr_r;
  logic pipe_advance;
  logic head_take;
  logic in_train;
  logic [15:0] factor_lo;
  logic [15:0] factor_hi;
  job_ctx_t head_ctx;
  pipe_t head;

  // Alignment
  logic [OUT_DATA_W-1:0] carry_data_r;
  logic [OUT_STRB_W-1:0] carry_strb_r;
  logic flush_pending_r;
  logic [ADDR_W-1:0] flush_addr_r;
  logic [ROW_BEATS_W-1:0] flush_beat_r;
  logic [ROW_BEATS_W-1:0] flush_total_r;
  logic [JOB_SLOT_W-1:0] flush_job_r;
  logic [BAG_W-1:0] flush_bag_r;
  logic [OFFSET_W-1:0] head_offset;
  logic [11:0] head_row_bytes;
  logic [ROW_BEATS_W-1:0] head_total;
  logic head_needs_flush;
  logic [OUT_DATA_W-1:0] shifted_data;
  logic [OUT_STRB_W-1:0] shifted_strb;
  logic [OUT_DATA_W-1:0] flush_data;
  logic [OUT_STRB_W-1:0] flush_strb;

  // Emitted memory beat
  logic mem_emit;
  logic [ADDR_W-1:0] emit_addr;
  logic [ROW_BEATS_W-1:0] emit_beat;
  logic [ROW_BEATS_W-1:0] emit_total;
  logic [OUT_DATA_W-1:0] emit_data;
  logic [OUT_STRB_W-1:0] emit_strb;
  logic [JOB_SLOT_W-1:0] emit_job;
  logic [BAG_W-1:0] emit_bag;
  logic emit_burst_start;
  logic emit_burst_last;
  logic [ROW_BEATS_W:0] emit_to_line;
  logic [ROW_BEATS_W:0] emit_remaining;
  logic [7:0] emit_len;
  logic [3:0] burst_left_r;
  logic mem_room;
  logic mem_busy;
  logic switch_wait;

  // Write slots
  logic txn_found;
  logic [OUT_TXN_W-1:0] txn_alloc;
  logic [OUT_ID_W-1:0] txn_id;
  logic txn_take;
  logic [OUT_TXN_W-1:0] expire_idx;
  logic [JOB_SLOT_W-1:0] expire_job;
  logic [BAG_W-1:0] expire_bag;
  logic [OUT_TXN_W-1:0] b_slot;
  logic b_fire;
  logic b_match;
  logic [JOB_SLOT_W-1:0] b_job;
  logic [BAG_W-1:0] b_bag;

  // Jobs
  logic [NUM_JOB_SLOTS-1:0][OUT_TXN_W:0] job_pending_r;
  logic [NUM_JOB_SLOTS-1:0] job_eoj_r;
  logic [NUM_JOB_SLOTS-1:0] job_done_sent_r;
  err_reason_e [NUM_JOB_SLOTS-1:0] job_reason_r;
  logic [NUM_JOB_SLOTS-1:0][BAG_W-1:0] job_bag_r;
  logic [NUM_JOB_SLOTS-1:0] job_ready;
  logic done_found;
  logic [JOB_SLOT_W-1:0] done_idx;
  logic [NUM_JOB_SLOTS-1:0] done_onehot;

  // Channel FIFOs
  logic aw_push;
  logic aw_push_ready;
  aw_t aw_in;
  logic aw_queue_valid;
  aw_t aw_queue;
  logic aw_queue_live;
  logic aw_queue_pop;
  logic aw_out_valid_r;
  aw_t aw_out_r;
  logic aw_out_free;
  logic w_push;
  logic w_push_ready;
  w_t w_in;
  logic w_queue_valid;
  w_t w_out;
  logic w_pop;
  logic plan_push_ready;
  logic plan_valid;
  logic plan_send;
  logic axis_push;
  logic axis_push_ready;
  logic axis_pop;
  axis_t axis_in;
  axis_t axis_out;

  // Errors
  logic err_valid_r;
  err_event_t err_event_r;
  logic err_free;
  logic expire_take;
  logic b_error;
  logic b_late;

  //
  // Row placement: a training row goes back into the trained table, so its
  // job slot takes the table's base and stride in place of the output's
  //
  always_comb begin
    for (int job = 0; job < NUM_JOB_SLOTS; job++) begin
      slot_train[job] = i_job_ctx[job].update;
      if (i_job_ctx[job].update) begin
        slot_dest[job] = DEST_MEM;
        slot_base[job] = i_job_ctx[job].tdesc.base;
        slot_stride_lo[job] = i_job_ctx[job].tdesc.stride;
        slot_stride_hi[job] = i_job_ctx[job].tdesc.stride;
        slot_row_bytes[job] = (12'(i_job_ctx[job].tdesc.dim) << 2) + 12'd4;
      end else begin
        slot_dest[job] = i_job_ctx[job].dest;
        slot_base[job] = i_job_ctx[job].out_base;
        slot_stride_lo[job] = i_job_ctx[job].out_stride[15:0];
        slot_stride_hi[job] = i_job_ctx[job].out_stride[31:16];
        slot_row_bytes[job] = 12'(i_job_ctx[job].tdesc.dim) *
            12'(out_elem_bytes(i_job_ctx[job].out_fmt));
      end
    end
  end

  //
  // Address pipeline: a forward row is bag x OUT_STRIDE and a training row
  // row x STRIDE, each as two 16 x 16 products
  //
  assign in_train = slot_train[i_out.job_slot];
  assign factor_lo = in_train ? i_out.row[15:0] : i_out.bag;
  assign factor_hi = in_train ? i_out.row[31:16] : i_out.bag;
  assign pipe_advance = !pipe_valid_r[PIPE-1] || head_take;
  assign o_out_ready = i_rst_n && pipe_advance;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pipe_valid_r <= '0;
    end else if (pipe_advance) begin
      pipe_valid_r <= {pipe_valid_r[PIPE-2:0], i_out_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    if (pipe_advance) begin
      pipe_r[0].beat <= i_out;
      pipe_r[0].dest <= slot_dest[i_out.job_slot];
      pipe_r[0].drop <= in_train && i_out.poison && !i_out.eoj;
      product_lo_r <= factor_lo * slot_stride_lo[i_out.job_slot];
      product_hi_r <= factor_hi * slot_stride_hi[i_out.job_slot];
      pipe_r[1] <= pipe_r[0];
      partial_r <= slot_base[pipe_r[0].beat.job_slot] + ADDR_W'(product_lo_r);
      partial_hi_r <= product_hi_r;
      pipe_r[2] <= pipe_r[1];
      row_addr_r <= partial_r + (ADDR_W'(partial_hi_r) << 16);
    end
  end

  assign head = pipe_r[PIPE-1];
  assign head_ctx = i_job_ctx[head.beat.job_slot];

  //
  // Line alignment
  //
  assign head_offset = row_addr_r[OFFSET_W-1:0];
  assign head_row_bytes = slot_row_bytes[head.beat.job_slot];
  assign head_total = ROW_BEATS_W'((13'(head_offset) + 13'(head_row_bytes) + 13'(LINE_BYTES - 1)) >> 6);
  assign head_needs_flush = (head_offset != '0) && head.beat.last
      && ((head.beat.keep >> (LINE_BYTES - 32'(head_offset))) != '0);

  // Rows leave in job order across the two ports, so a row waits until every
  // earlier row has left the other port. This costs a drain only where the
  // destination changes.
  assign mem_busy = flush_pending_r || aw_queue_valid || aw_out_valid_r || w_queue_valid;
  assign switch_wait = (head.dest == DEST_STREAM) ? mem_busy : o_m_axis_tvalid;

  always_comb begin
    shifted_data = head.beat.data << (8 * head_offset);
    shifted_strb = head.beat.keep << head_offset;
    if (head_offset != '0 && head.beat.beat != '0) begin
      shifted_data = shifted_data | (carry_data_r >> (8 * (LINE_BYTES - 32'(head_offset))));
      shifted_strb = shifted_strb | (carry_strb_r >> (LINE_BYTES - 32'(head_offset)));
    end
    flush_data = carry_data_r >> (8 * (LINE_BYTES - 32'(flush_addr_r[OFFSET_W-1:0])));
    flush_strb = carry_strb_r >> (LINE_BYTES - 32'(flush_addr_r[OFFSET_W-1:0]));
  end

  // One beat leaves per cycle: a flush beat first, else the head
  always_comb begin
    mem_emit   = 1'b0;
    emit_addr  = '0;
    emit_beat  = '0;
    emit_total = '0;
    emit_data  = '0;
    emit_strb  = '0;
    emit_job   = '0;
    emit_bag   = '0;
    if (flush_pending_r) begin
      mem_emit   = 1'b1;
      emit_addr  = {flush_addr_r[ADDR_W-1:OFFSET_W], 6'b0} + (ADDR_W'(flush_beat_r) << 6);
      emit_beat  = flush_beat_r;
      emit_total = flush_total_r;
      emit_data  = flush_data;
      emit_strb  = flush_strb;
      emit_job   = flush_job_r;
      emit_bag   = flush_bag_r;
    end else if (pipe_valid_r[PIPE-1] && !head.beat.eoj && !head.drop && head.dest == DEST_MEM
        && !switch_wait) begin
      mem_emit   = 1'b1;
      emit_addr  = {row_addr_r[ADDR_W-1:OFFSET_W], 6'b0} + (ADDR_W'(head.beat.beat) << 6);
      emit_beat  = ROW_BEATS_W'(head.beat.beat);
      emit_total = head_total;
      emit_data  = shifted_data;
      emit_strb  = shifted_strb;
      emit_job   = head.beat.job_slot;
      emit_bag   = head.beat.bag;
    end
  end

  assign emit_remaining = {1'b0, emit_total} - {1'b0, emit_beat};
  assign emit_to_line = 7'(16) - 7'(emit_addr[9:6]);
  assign emit_burst_start = (emit_beat == '0) || (emit_addr[9:6] == 4'd0);
  assign emit_len = 8'((emit_remaining < emit_to_line) ? emit_remaining : emit_to_line) - 8'd1;
  assign emit_burst_last = emit_burst_start ? (emit_len == 8'd0) : (burst_left_r == 4'd1);

  // A burst start needs a free write ID and room for its address
  assign mem_room = w_push_ready && (!emit_burst_start || (aw_push_ready && txn_found));

  always_comb begin
    head_take = 1'b0;
    if (flush_pending_r) begin
      head_take = 1'b0;
    end else if (pipe_valid_r[PIPE-1]) begin
      if (head.beat.eoj || head.drop) begin
        head_take = 1'b1;
      end else if (switch_wait) begin
        head_take = 1'b0;
      end else if (head.dest == DEST_STREAM) begin
        head_take = axis_push_ready;
      end else begin
        head_take = mem_room;
      end
    end
  end

  assign w_push   = mem_emit && mem_room;
  assign aw_push  = w_push && emit_burst_start;
  assign txn_take = aw_push;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flush_pending_r <= 1'b0;
      burst_left_r <= '0;
    end else begin
      if (flush_pending_r && w_push) begin
        flush_pending_r <= 1'b0;
      end else if (head_take && !head.beat.eoj && !head.drop && head.dest == DEST_MEM
          && head_needs_flush) begin
        flush_pending_r <= 1'b1;
      end
      if (w_push) begin
        burst_left_r <= emit_burst_start ? emit_len[3:0] : burst_left_r - 4'd1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (head_take && !head.beat.eoj && !head.drop && head.dest == DEST_MEM) begin
      carry_data_r  <= head.beat.data;
      carry_strb_r  <= head.beat.keep;
      flush_addr_r  <= row_addr_r;
      flush_beat_r  <= ROW_BEATS_W'(head.beat.beat) + 1'b1;
      flush_total_r <= head_total;
      flush_job_r   <= head.beat.job_slot;
      flush_bag_r   <= head.beat.bag;
    end
  end

  //
  // Channel FIFOs
  //
  assign aw_in.id   = txn_id;
  assign aw_in.addr = emit_addr;
  assign aw_in.len  = emit_len;
  assign w_in.data  = emit_data;
  assign w_in.strb  = emit_strb;
  assign w_in.last  = emit_burst_last;

  nh_fifo #(
      .WIDTH($bits(aw_t)),
      .DEPTH(AW_FIFO_DEPTH)
  ) u_aw_fifo (
      .i_clk,
      .i_rst_n,
      .i_push_valid(aw_push),
      .o_push_ready(aw_push_ready),
      .i_push_data(aw_in),
      .o_pop_valid(aw_queue_valid),
      .i_pop_ready(aw_queue_pop),
      .o_pop_data(aw_queue),
      .o_count(),
      .o_empty(),
      .o_full()
  );

  // Presented AW. The queue head moves up once the register is free, or is
  // dropped as soon as its slot has retired. Each move or drop leaves a send
  // or drop mark for the burst's data in the plan queue.
  assign aw_out_free  = !aw_out_valid_r || i_m_out_awready;
  assign aw_queue_pop = aw_queue_valid && plan_push_ready && (aw_out_free || !aw_queue_live);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_out_valid_r <= 1'b0;
    end else if (aw_out_free) begin
      aw_out_valid_r <= aw_queue_pop && aw_queue_live;
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_out_free) begin
      aw_out_r <= aw_queue;
    end
  end

  nh_fifo #(
      .WIDTH(1),
      .DEPTH(PLAN_DEPTH)
  ) u_plan_fifo (
      .i_clk,
      .i_rst_n,
      .i_push_valid(aw_queue_pop),
      .o_push_ready(plan_push_ready),
      .i_push_data(aw_queue_live),
      .o_pop_valid(plan_valid),
      .i_pop_ready(w_pop && w_out.last),
      .o_pop_data(plan_send),
      .o_count(),
      .o_empty(),
      .o_full()
  );

  // Data of a burst goes out once its AW is presented, never before, and is
  // thrown away for a dropped burst
  nh_fifo #(
      .WIDTH($bits(w_t)),
      .DEPTH(W_FIFO_DEPTH)
  ) u_w_fifo (
      .i_clk,
      .i_rst_n,
      .i_push_valid(w_push),
      .o_push_ready(w_push_ready),
      .i_push_data(w_in),
      .o_pop_valid(w_queue_valid),
      .i_pop_ready(w_pop),
      .o_pop_data(w_out),
      .o_count(),
      .o_empty(),
      .o_full()
  );

  assign w_pop = w_queue_valid && plan_valid && (!plan_send || i_m_out_wready);

  assign o_m_out_awvalid = aw_out_valid_r;
  assign o_m_out_awid = aw_out_r.id;
  assign o_m_out_awaddr = aw_out_r.addr;
  assign o_m_out_awlen = aw_out_r.len;
  assign o_m_out_awsize = 3'd6;
  assign o_m_out_awburst = 2'b01;
  assign o_m_out_wvalid = w_queue_valid && plan_valid && plan_send;
  assign o_m_out_wdata = w_out.data;
  assign o_m_out_wstrb = w_out.strb;
  assign o_m_out_wlast = w_out.last;

  // Stream
  assign axis_push = head_take && !head.beat.eoj && !head.drop && head.dest == DEST_STREAM;
  assign axis_in.data = head.beat.data;
  assign axis_in.keep = head.beat.keep;
  assign axis_in.last = head.beat.last;
  assign axis_in.user = {head.beat.poison, head.beat.bag, head_ctx.tag, head_ctx.queue};
  assign axis_in.job_slot = head.beat.job_slot;
  assign axis_pop = o_m_axis_tvalid && i_m_axis_tready;

  nh_skid #(
      .WIDTH($bits(axis_t))
  ) u_axis_skid (
      .i_clk,
      .i_rst_n,
      .i_valid(axis_push),
      .o_ready(axis_push_ready),
      .i_data (axis_in),
      .o_valid(o_m_axis_tvalid),
      .i_ready(i_m_axis_tready),
      .o_data (axis_out)
  );

  assign o_m_axis_tdata = axis_out.data;
  assign o_m_axis_tkeep = axis_out.keep;
  assign o_m_axis_tlast = axis_out.last;
  assign o_m_axis_tuser = axis_out.user;

  //
  // Write slots
  //
  assign o_m_out_bready = i_rst_n && err_free;
  assign b_fire = i_m_out_bvalid && o_m_out_bready;
  assign b_slot = i_m_out_bid[OUT_TXN_W-1:0];

  nh_out_txn u_txn (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_wdog        (i_wdog_out),
      .o_free        (txn_found),
      .o_slot        (txn_alloc),
      .o_id          (txn_id),
      .i_take        (txn_take),
      .i_take_job    (emit_job),
      .i_take_bag    (emit_bag),
      .i_check_id    (aw_queue.id),
      .o_check_live  (aw_queue_live),
      .i_hold_valid  (aw_out_valid_r),
      .i_hold_slot   (aw_out_r.id[OUT_TXN_W-1:0]),
      .i_b_fire      (b_fire),
      .i_b_id        (i_m_out_bid),
      .i_b_resp_error(i_m_out_bresp[1]),
      .o_b_match     (b_match),
      .o_b_error     (b_error),
      .o_b_late      (b_late),
      .o_b_job       (b_job),
      .o_b_bag       (b_bag),
      .i_err_free    (err_free),
      .o_expire      (expire_take),
      .o_expire_slot (expire_idx),
      .o_expire_job  (expire_job),
      .o_expire_bag  (expire_bag)
  );

  //
  // Job completion
  //
  always_comb begin
    for (int job = 0; job < NUM_JOB_SLOTS; job++) begin
      job_ready[job] = job_eoj_r[job] && !job_done_sent_r[job] && (job_pending_r[job] == '0);
    end
  end

  nh_find_first #(
      .N(NUM_JOB_SLOTS)
  ) u_done_find (
      .i_vec(job_ready),
      .o_found(done_found),
      .o_idx(done_idx),
      .o_onehot(done_onehot)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_pending_r <= '0;
      job_eoj_r <= '0;
      job_done_sent_r <= '0;
      job_reason_r <= '{default: ERR_NONE};
      job_bag_r <= '0;
    end else begin
      // Outstanding bursts and stream beats not yet accepted, per job
      for (int job = 0; job < NUM_JOB_SLOTS; job++) begin
        job_pending_r[job] <= job_pending_r[job]
            + (OUT_TXN_W + 1)'(txn_take && emit_job == JOB_SLOT_W'(job))
            + (OUT_TXN_W + 1)'(axis_push && head.beat.job_slot == JOB_SLOT_W'(job))
            - (OUT_TXN_W + 1)'(b_match && b_job == JOB_SLOT_W'(job))
            - (OUT_TXN_W + 1)'(expire_take && expire_job == JOB_SLOT_W'(job))
            - (OUT_TXN_W + 1)'(axis_pop && axis_out.job_slot == JOB_SLOT_W'(job));
      end
      // The job keeps its failed write of the lowest bag, and within that bag
      // an error response before a timeout, whatever order they are found in
      if (b_error && (job_reason_r[b_job] == ERR_NONE || b_bag < job_bag_r[b_job]
          || (b_bag == job_bag_r[b_job] && job_reason_r[b_job] == ERR_OUT_TIMEOUT))) begin
        job_reason_r[b_job] <= ERR_OUT_WRITE;
        job_bag_r[b_job] <= b_bag;
      end
      if (expire_take && (job_reason_r[expire_job] == ERR_NONE
          || expire_bag < job_bag_r[expire_job])) begin
        job_reason_r[expire_job] <= ERR_OUT_TIMEOUT;
        job_bag_r[expire_job] <= expire_bag;
      end
      if (done_found) begin
        job_done_sent_r[done_idx] <= 1'b1;
      end
      // A new job in the slot starts when its first beat leaves the pipeline
      if (pipe_valid_r[PIPE-1] && head_take && job_done_sent_r[head.beat.job_slot]) begin
        job_done_sent_r[head.beat.job_slot] <= 1'b0;
        job_eoj_r[head.beat.job_slot] <= 1'b0;
        job_reason_r[head.beat.job_slot] <= ERR_NONE;
        job_bag_r[head.beat.job_slot] <= '0;
      end
      if (pipe_valid_r[PIPE-1] && head_take && head.beat.eoj) begin
        job_eoj_r[head.beat.job_slot] <= 1'b1;
      end
    end
  end

  assign o_job_done_valid = done_found;
  assign o_job_done.slot = done_idx;
  assign o_job_done.write_reason = job_reason_r[done_idx];
  assign o_job_done.write_bag = job_bag_r[done_idx];

  //
  // Error events
  //
  assign err_free = !err_valid_r || i_err_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_valid_r <= 1'b0;
      err_event_r <= '0;
    end else if (err_free) begin
      err_valid_r <= 1'b0;
      if (b_late) begin
        err_valid_r <= 1'b1;
        err_event_r <= '0;
        err_event_r.reason <= ERR_LATE_RESPONSE;
      end else if (b_error) begin
        err_valid_r <= 1'b1;
        err_event_r.reason <= ERR_OUT_WRITE;
        err_event_r.queue <= i_job_ctx[b_job].queue;
        err_event_r.job_tag <= i_job_ctx[b_job].tag;
        err_event_r.bag <= b_bag;
        err_event_r.table_id <= i_job_ctx[b_job].table_id;
        err_event_r.index <= '0;
        err_event_r.row_bag <= slot_train[b_job];
      end else if (expire_take) begin
        err_valid_r <= 1'b1;
        err_event_r.reason <= ERR_OUT_TIMEOUT;
        err_event_r.queue <= i_job_ctx[expire_job].queue;
        err_event_r.job_tag <= i_job_ctx[expire_job].tag;
        err_event_r.bag <= expire_bag;
        err_event_r.table_id <= i_job_ctx[expire_job].table_id;
        err_event_r.index <= '0;
        err_event_r.row_bag <= slot_train[expire_job];
      end
    end
  end

  assign o_err_valid = err_valid_r;
  assign o_err_event = err_event_r;

  logic unused_ok;
  // txn_alloc and expire_idx name the slot for the proofs and benches
  assign unused_ok = ^{done_onehot, head_ctx, i_m_out_bresp[0], b_slot, txn_alloc, expire_idx};

`ifndef SYNTHESIS
  // Assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_m_out_awvalid && !i_m_out_awready |=> o_m_out_awvalid && $stable(
      o_m_out_awid
  ) && $stable(
      o_m_out_awaddr
  ) && $stable(
      o_m_out_awlen
  ))
  else $error("AW changed while waiting");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_m_out_wvalid && !i_m_out_wready |=> o_m_out_wvalid && $stable(
      o_m_out_wdata
  ))
  else $error("W changed while waiting");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_m_axis_tvalid && !i_m_axis_tready |=> o_m_axis_tvalid
                   && $stable(
      o_m_axis_tdata
  ) && $stable(
      o_m_axis_tuser
  ))
  else $error("stream beat changed while waiting");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_m_out_awvalid |-> 13'(o_m_out_awaddr[11:0]) + (13'(o_m_out_awlen) + 13'd1) * 13'd64
                   <= 13'h1000)
  else $error("burst crosses 4 KiB");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) txn_take |-> txn_found)
  else $error("burst started without a free write slot");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   aw_queue_pop && aw_queue_live |=> o_m_out_awvalid)
  else $error("live burst left the AW queue without being presented");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   w_queue_valid && !plan_valid |-> aw_queue_valid)
  else $error("burst data waits with no AW queued for it");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   mem_emit && !flush_pending_r |-> !head.drop)
  else $error("row marked not to be written reached the write channel");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   axis_push |-> !slot_train[head.beat.job_slot])
  else $error("training row sent to the stream");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_err_valid && o_err_event.row_bag |-> o_err_event.reason inside {ERR_OUT_WRITE, ERR_OUT_TIMEOUT})
  else $error("row bag flag on a record that is not a row write");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !(axis_push && mem_busy) && !(w_push && !flush_pending_r && o_m_axis_tvalid))
  else $error("row overtook an earlier row on the other port");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_err_valid && !i_err_ready |=> o_err_valid && $stable(
      o_err_event
  ))
  else $error("error event changed while waiting");
  // Reset edges gone by, so that the check skips the flops' power-up values.
  // $past has no defined value at the first edge, where it failed on some seeds.
  logic [1:0] reset_edges;
  initial reset_edges = '0;
  always @(posedge i_clk) reset_edges <= !i_rst_n ? reset_edges + {1'b0, reset_edges != 2'd3} : '0;

  assert property (@(posedge i_clk) !i_rst_n && reset_edges >= 2'd2
                   |-> !o_m_out_awvalid && !o_m_out_wvalid && !o_m_axis_tvalid && !o_job_done_valid)
  else $error("output valid in reset");
  // One failed write at most per cycle, so each update of a job's failed
  // write compares against the one it holds
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(b_error && expire_take))
  else $error("error response and timeout taken in one cycle");
  for (genvar job = 0; job < NUM_JOB_SLOTS; job++) begin : g_write_reason
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     job_reason_r[job] != ERR_NONE && !job_done_sent_r[job]
                     |=> job_reason_r[job] != ERR_NONE && job_bag_r[job] <= $past(
        job_bag_r[job]
    ))
    else $error("failed write of job slot %0d moved to a higher bag", job);
  end
`endif

endmodule
