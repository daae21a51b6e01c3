// 32-lane FP32 reducer with an accumulator of eight bags
//
// Each row chunk reads its bag's accumulator word, runs through 32 five-stage
// FMA lanes (or maximumNumber) and is written back eight cycles after the read.
// A read waits while an older write to the same window slot and chunk is in
// flight, so eight interleaved bags run at one beat a cycle and every bag adds
// in index order. A bag is closed after its last row by a check pass, which
// reads each word for its ECC only, and an output pass that sends the words
// out. So a double error poisons the bag before any of its chunks leaves. The
// row bag of an UPDATE entry stores its one row unchanged, as max stores a
// bag's first row, and leaves with the row's momentum and number.
module nh_red
  import nh_pkg::*;
  import nh_red_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Jobs
    input job_ctx_t [NUM_JOB_SLOTS-1:0] i_job_ctx,

    // Lane beats
    input  logic       i_beat_valid,
    output logic       o_beat_ready,
    input  lane_beat_t i_beat,

    // Pooled chunks
    output logic        o_final_valid,
    input  logic        i_final_ready,
    output final_beat_t o_final,

    // Errors and ECC
    output logic        o_err_valid,
    input  logic        i_err_ready,
    output err_event_t  o_err_event,
    output ecc_count_t  o_ecc_count,
    input  ecc_inject_t i_ecc_inject,
    output logic        o_ecc_inject_done
);

  localparam int ACC_CODE_W = ACC_DATA_W + nh_secded_pkg::nh_secded_wide_check_w(
      ACC_DATA_W, ACC_GRANULE_W
  );
  localparam int ACC_GRANULES = nh_secded_pkg::nh_secded_granules(ACC_DATA_W, ACC_GRANULE_W);
  localparam int SINGLE_COUNT_W = $clog2(ACC_GRANULES + 1);
  localparam int CLOSE_COUNT_W = $clog2(CLOSE_QUEUE_DEPTH + 1);
  localparam int ERR_COUNT_W = $clog2(ERR_QUEUE_DEPTH + 1);

  typedef logic [LANES-1:0][FP_W-1:0] lanes_t;

  // Input skid
  logic       beat_valid;
  lane_beat_t beat;
  logic       take_beat;

  nh_skid #(
      .WIDTH($bits(lane_beat_t))
  ) u_beat_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_beat_valid),
      .o_ready(o_beat_ready),
      .i_data (i_beat),
      .o_valid(beat_valid),
      .i_ready(take_beat),
      .o_data (beat)
  );

  // Pipeline registers, declared here for the hazard check
  logic                                           r1_valid;
  red_op_t                                        r1_op;
  lanes_t                                         r1_data;
  logic                                           r2_valid;
  red_op_t                                        r2_op;
  lanes_t                                         r2_data;
  lanes_t                                         r2_acc;
  logic        [ FMA_LATENCY-1:0]                 fma_tag_valid_r;
  logic        [ FMA_LATENCY-1:0][ACC_ADDR_W-1:0] fma_tag_addr_r;
  logic                                           front_advance;

  slot_state_t [WINDOW_SLOTS-1:0]                 slot_r;
  slot_state_t [WINDOW_SLOTS-1:0]                 slot_nxt;

  // A word may be read once no write to it is in flight
  function automatic logic write_pending(input logic [ACC_ADDR_W-1:0] addr);
    write_pending = 1'b0;
    if (r1_valid && r1_op.kind == OP_ROW && acc_addr(r1_op.win_slot, r1_op.chunk) == addr) begin
      write_pending = 1'b1;
    end
    if (r2_valid && r2_op.kind == OP_ROW && acc_addr(r2_op.win_slot, r2_op.chunk) == addr) begin
      write_pending = 1'b1;
    end
    for (int stage = 0; stage < FMA_LATENCY; stage++) begin
      if (fma_tag_valid_r[stage] && fma_tag_addr_r[stage] == addr) begin
        write_pending = 1'b1;
      end
    end
  endfunction

  // Close queue
  logic                             close_push;
  close_entry_t                     close_push_entry;
  logic                             close_head_valid;
  close_entry_t                     close_head;
  logic                             close_pop;
  logic                             close_full;
  logic                             unused_close_push_ready;
  logic                             unused_close_empty;
  logic         [CLOSE_COUNT_W-1:0] unused_close_count;

  nh_fifo #(
      .WIDTH($bits(close_entry_t)),
      .DEPTH(CLOSE_QUEUE_DEPTH)
  ) u_close_queue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(close_push),
      .o_push_ready(unused_close_push_ready),
      .i_push_data (close_push_entry),
      .o_pop_valid (close_head_valid),
      .i_pop_ready (close_pop),
      .o_pop_data  (close_head),
      .o_count     (unused_close_count),
      .o_empty     (unused_close_empty),
      .o_full      (close_full)
  );

  // Closer: a check pass and an output pass per bag, or zeros, in close order
  close_phase_e                  close_phase_r;
  close_phase_e                  close_phase_nxt;
  logic         [   CHUNK_W-1:0] close_chunk_r;
  logic         [   CHUNK_W-1:0] close_chunk_nxt;
  logic                          close_has_data;
  logic                          close_poison;
  logic         [   CHUNK_W-1:0] close_last_chunk;
  logic         [JOB_SLOT_W-1:0] close_job_slot;
  logic         [     BAG_W-1:0] close_bag;
  red_op_e                       close_kind;
  logic         [   CHUNK_W-1:0] close_op_chunk;
  logic                          close_pass_end;
  logic                          close_done;
  logic                          close_reads;
  logic                          close_ready;
  logic                          issue_close;

  always_comb begin
    close_has_data = slot_r[close_head.win_slot].has_data;
    close_poison = slot_r[close_head.win_slot].poison;
    close_last_chunk = slot_r[close_head.win_slot].last_chunk;
    close_job_slot = slot_r[close_head.win_slot].job_slot;
    close_bag = slot_r[close_head.win_slot].bag;
    unique case (close_phase_r)
      CLOSE_CHECK:  close_kind = OP_CHECK;
      CLOSE_OUTPUT: close_kind = OP_OUTPUT;
      CLOSE_ZERO:   close_kind = OP_ZERO;
      default: begin
        if (close_head.is_eoj) begin
          close_kind = OP_EOJ;
        end else if (!close_has_data || close_poison) begin
          close_kind = OP_ZERO;
        end else begin
          close_kind = OP_CHECK;
        end
      end
    endcase
    close_op_chunk = (close_phase_r == CLOSE_START) ? '0 : close_chunk_r;
    close_pass_end = (close_op_chunk == close_last_chunk);
    close_done = (close_kind == OP_EOJ) || (close_kind != OP_CHECK && close_pass_end);
    close_reads = (close_kind == OP_CHECK) || (close_kind == OP_OUTPUT);
    close_ready = close_head_valid &&
        !(close_reads && write_pending(acc_addr(close_head.win_slot, close_op_chunk)));
    issue_close = front_advance && close_ready;

    close_phase_nxt = close_phase_r;
    close_chunk_nxt = close_chunk_r;
    if (issue_close) begin
      if (close_done) begin
        close_phase_nxt = CLOSE_START;
        close_chunk_nxt = '0;
      end else if (close_pass_end) begin
        close_phase_nxt = CLOSE_OUTPUT;
        close_chunk_nxt = '0;
      end else begin
        unique case (close_kind)
          OP_CHECK:  close_phase_nxt = CLOSE_CHECK;
          OP_OUTPUT: close_phase_nxt = CLOSE_OUTPUT;
          default:   close_phase_nxt = CLOSE_ZERO;
        endcase
        close_chunk_nxt = close_op_chunk + 1'b1;
      end
    end
  end

  assign close_pop = issue_close && close_done;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      close_phase_r <= CLOSE_START;
      close_chunk_r <= '0;
    end else begin
      close_phase_r <= close_phase_nxt;
      close_chunk_r <= close_chunk_nxt;
    end
  end

  // Input beats: rows become operations, markers only change the bag state
  pool_e                  beat_pool;
  logic   [    DIM_W-1:0] beat_dim;
  logic                   beat_has_data;
  logic                   beat_slot_closing;
  logic   [BAG_LEN_W-1:0] beat_count;
  logic                   unused_first_row;
  logic                   beat_is_row;
  logic                   beat_closes;
  logic                   beat_ready;
  logic                   beat_fresh;
  logic   [    DIM_W-1:0] beat_dim_last;
  lanes_t                 beat_data;

  always_comb begin
    beat_pool = i_job_ctx[beat.job_slot].pool;
    beat_dim = i_job_ctx[beat.job_slot].tdesc.dim;
    beat_has_data = slot_r[beat.win_slot].has_data;
    beat_slot_closing = slot_r[beat.win_slot].closing;
    beat_count = slot_r[beat.win_slot].count;
    beat_is_row = !beat.eoj && !beat.no_row;
    beat_closes = !beat.eoj && beat.last_row && (beat.no_row || beat.last_chunk);
    beat_fresh = !beat_has_data;
    beat_dim_last = beat_dim - 1'b1;
    if (beat.eoj) begin
      beat_ready = !close_full;
    end else begin
      beat_ready = !close_full && !beat_slot_closing &&
          !(beat_is_row && write_pending(acc_addr(beat.win_slot, beat.chunk)));
    end
    for (int lane = 0; lane < LANES; lane++) begin
      beat_data[lane] = beat.lane_valid[lane] ? beat.data[lane] : '0;
    end
  end

  assign take_beat = front_advance && !close_ready && beat_valid && beat_ready;
  assign unused_first_row = beat.first_row;

  assign close_push = take_beat && (beat.eoj || beat_closes);
  assign close_push_entry = '{
          is_eoj: beat.eoj,
          win_slot: beat.win_slot,
          job_slot: beat.job_slot
      };

  // Stage R0: issue one operation and its accumulator read
  logic                     issue_valid;
  red_op_t                  issue_op;
  logic                     acc_re;
  logic    [ACC_ADDR_W-1:0] acc_raddr;

  always_comb begin
    issue_op = '0;
    issue_valid = 1'b0;
    if (issue_close) begin
      issue_valid = 1'b1;
      issue_op.kind = close_kind;
      issue_op.win_slot = close_head.win_slot;
      issue_op.chunk = close_op_chunk;
      issue_op.job_slot = close_head.is_eoj ? close_head.job_slot : close_job_slot;
      issue_op.bag = close_bag;
      issue_op.read = close_reads;
      issue_op.factor = FP32_ONE;
      issue_op.close_last = close_done && !close_head.is_eoj;
      issue_op.row_bag = slot_r[close_head.win_slot].row_bag;
    end else if (take_beat && beat_is_row) begin
      issue_valid = 1'b1;
      issue_op.kind = OP_ROW;
      issue_op.win_slot = beat.win_slot;
      issue_op.chunk = beat.chunk;
      issue_op.job_slot = beat.job_slot;
      issue_op.bag = beat.bag;
      issue_op.read = !beat_fresh;
      issue_op.maximum = (beat_pool == POOL_MAX) || beat.row_bag;
      issue_op.factor = (beat_pool == POOL_WSUM) ? beat.weight : FP32_ONE;
      issue_op.row_bag = beat.row_bag;
    end
    acc_re = issue_valid && issue_op.read;
    acc_raddr = acc_addr(issue_op.win_slot, issue_op.chunk);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r1_valid <= 1'b0;
    end else if (front_advance) begin
      r1_valid <= issue_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (front_advance) begin
      r1_op   <= issue_op;
      r1_data <= beat_data;
    end
  end

  // Accumulator RAM
  logic [ACC_CODE_W-1:0] acc_rcode;
  logic                  acc_we;
  logic [ACC_ADDR_W-1:0] acc_waddr;
  logic [ACC_CODE_W-1:0] acc_wcode;

  nh_ram_1r1w #(
      .DEPTH(ACC_DEPTH),
      .WIDTH(ACC_CODE_W)
  ) u_acc_ram (
      .i_clk  (i_clk),
      .i_re   (acc_re),
      .i_raddr(acc_raddr),
      .o_rdata(acc_rcode),
      .i_we   (acc_we),
      .i_waddr(acc_waddr),
      .i_wdata(acc_wcode)
  );

  // Stage R1: SECDED decode
  lanes_t                      acc_decoded;
  logic                        acc_single;
  logic                        acc_double;
  logic   [SINGLE_COUNT_W-1:0] acc_single_count;
  logic                        r1_checked;
  logic                        r1_double;
  lanes_t                      r1_acc;

  nh_secded_dec_wide #(
      .DATA_W   (ACC_DATA_W),
      .GRANULE_W(ACC_GRANULE_W)
  ) u_acc_dec (
      .i_code        (acc_rcode),
      .o_data        (acc_decoded),
      .o_single      (acc_single),
      .o_double      (acc_double),
      .o_single_count(acc_single_count)
  );

  // The output pass reads words the check pass has already counted
  assign r1_checked = r1_valid && r1_op.read && (r1_op.kind != OP_OUTPUT);
  assign r1_double  = r1_checked && acc_double;

  always_comb begin
    if (r1_op.read) begin
      r1_acc = acc_decoded;
    end else if (r1_op.maximum) begin
      r1_acc = r1_data;
    end else begin
      r1_acc = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r2_valid <= 1'b0;
    end else if (front_advance) begin
      r2_valid <= r1_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (front_advance) begin
      r2_op   <= r1_op;
      r2_data <= r1_data;
      r2_acc  <= r1_acc;
    end
  end

  // ECC counts and error events
  ecc_count_t                   ecc_count_r;
  logic                         err_push;
  err_event_t                   err_push_event;
  logic                         unused_acc_single;
  logic                         err_full;
  logic                         unused_err_push_ready;
  logic                         unused_err_empty;
  logic       [ERR_COUNT_W-1:0] unused_err_count;

  assign unused_acc_single = acc_single;
  assign err_push = front_advance && r1_double;
  assign err_push_event = '{
          reason: ERR_ACC_ECC,
          queue: i_job_ctx[r1_op.job_slot].queue,
          job_tag: i_job_ctx[r1_op.job_slot].tag,
          bag: r1_op.bag,
          table_id: i_job_ctx[r1_op.job_slot].table_id,
          index: '0,
          row_bag: r1_op.row_bag
      };

  nh_fifo #(
      .WIDTH($bits(err_event_t)),
      .DEPTH(ERR_QUEUE_DEPTH)
  ) u_err_queue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(err_push),
      .o_push_ready(unused_err_push_ready),
      .i_push_data (err_push_event),
      .o_pop_valid (o_err_valid),
      .i_pop_ready (i_err_ready),
      .o_pop_data  (o_err_event),
      .o_count     (unused_err_count),
      .o_empty     (unused_err_empty),
      .o_full      (err_full)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ecc_count_r <= '0;
    end else begin
      ecc_count_r <= '0;
      if (front_advance && r1_checked) begin
        ecc_count_r.single <= (acc_single_count > 3) ? 2'd3 : 2'(acc_single_count);
        ecc_count_r.double <= {1'b0, acc_double};
      end
    end
  end

  assign o_ecc_count = ecc_count_r;

  // Stage R2: FMA lanes for rows, final beats for closes and job ends
  logic        r2_emits;
  logic        final_ready;
  logic        fma_valid;
  logic        emit_valid;
  final_beat_t emit_beat;
  slot_state_t r2_slot;
  logic        unused_r2_fields;

  assign r2_emits = (r2_op.kind == OP_OUTPUT) || (r2_op.kind == OP_ZERO) || (r2_op.kind == OP_EOJ);
  assign front_advance = !(r2_valid && r2_emits && !final_ready) && !err_full;
  assign fma_valid = front_advance && r2_valid && (r2_op.kind == OP_ROW);
  assign emit_valid = front_advance && r2_valid && r2_emits;
  assign r2_slot = slot_r[r2_op.win_slot];
  assign unused_r2_fields = r2_op.read ^ r2_op.row_bag ^ (^r2_slot.job_slot) ^ (^r2_slot.bag)
      ^ r2_slot.closing;

  always_comb begin
    emit_beat = '0;
    emit_beat.job_slot = r2_op.job_slot;
    if (r2_op.kind == OP_EOJ) begin
      emit_beat.eoj = 1'b1;
    end else begin
      emit_beat.data = (r2_op.kind == OP_OUTPUT) ? r2_acc : '0;
      emit_beat.chunk = r2_op.chunk;
      emit_beat.last_chunk = (r2_op.chunk == r2_slot.last_chunk);
      emit_beat.lane_valid = '1;
      if (emit_beat.last_chunk && r2_slot.last_lanes != '0) begin
        emit_beat.lane_valid = ({{(LANES - 1) {1'b0}}, 1'b1} << r2_slot.last_lanes) - 1'b1;
      end
      emit_beat.bag = r2_op.bag;
      emit_beat.count = r2_slot.count;
      emit_beat.has_data = r2_slot.has_data;
      emit_beat.poison = r2_slot.poison;
      emit_beat.reason = r2_slot.reason;
      emit_beat.index = r2_slot.index;
      emit_beat.row_bag = r2_slot.row_bag;
      emit_beat.momentum = r2_slot.momentum;
    end
  end

  nh_skid #(
      .WIDTH($bits(final_beat_t))
  ) u_final_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(emit_valid),
      .o_ready(final_ready),
      .i_data (emit_beat),
      .o_valid(o_final_valid),
      .i_ready(i_final_ready),
      .o_data (o_final)
  );

  logic   [LANES-1:0] lane_valid_out;
  logic               unused_lane_valid;
  lanes_t             fma_result;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    nh_fp32_fma u_fma (
        .i_clk   (i_clk),
        .i_rst_n (i_rst_n),
        .i_hold  (1'b0),
        .i_valid (fma_valid),
        .i_max   (r2_op.maximum),
        .i_a     (r2_data[lane]),
        .i_b     (r2_op.factor),
        .i_c     (r2_acc[lane]),
        .o_valid (lane_valid_out[lane]),
        .o_result(fma_result[lane])
    );
  end

  assign unused_lane_valid = ^lane_valid_out[LANES-1:1];

  // Write addresses travel beside the FMA lanes and are the hazard tags
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fma_tag_valid_r <= '0;
    end else begin
      fma_tag_valid_r <= {fma_tag_valid_r[FMA_LATENCY-2:0], fma_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    fma_tag_addr_r <= {fma_tag_addr_r[FMA_LATENCY-2:0], acc_addr(r2_op.win_slot, r2_op.chunk)};
  end

  // Write-back with SECDED and error injection
  logic [ACC_CODE_W-1:0] acc_encoded;
  logic [ACC_CODE_W-1:0] inject_flip;

  nh_secded_enc_wide #(
      .DATA_W   (ACC_DATA_W),
      .GRANULE_W(ACC_GRANULE_W)
  ) u_acc_enc (
      .i_data(fma_result),
      .o_code(acc_encoded)
  );

  nh_ecc_inject #(
      .WIDTH(ACC_CODE_W)
  ) u_inject (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_arm   (i_ecc_inject.arm[RAM_ACC]),
      .i_double(i_ecc_inject.double),
      .i_bit   (i_ecc_inject.bit_pos),
      .i_we    (acc_we),
      .o_flip  (inject_flip),
      .o_done  (o_ecc_inject_done)
  );

  assign acc_we    = fma_tag_valid_r[FMA_LATENCY-1];
  assign acc_waddr = fma_tag_addr_r[FMA_LATENCY-1];
  assign acc_wcode = acc_encoded ^ inject_flip;

  // Bag state per window slot
  always_comb begin
    slot_nxt = slot_r;

    // A close clears its slot as its last chunk leaves
    if (emit_valid && r2_op.close_last) begin
      slot_nxt[r2_op.win_slot] = '0;
    end

    // Uncorrectable accumulator word, older than any beat in R0
    if (err_push) begin
      if (!slot_nxt[r1_op.win_slot].poison) begin
        slot_nxt[r1_op.win_slot].reason = ERR_ACC_ECC;
        slot_nxt[r1_op.win_slot].index  = '0;
      end
      slot_nxt[r1_op.win_slot].poison = 1'b1;
    end

    // ACC_ECC ranks behind every row cause of the bag, since when a word is
    // found bad depends on the pipeline and not on the bag's index order
    if (take_beat && !beat.eoj) begin
      if (beat.poison && (!slot_nxt[beat.win_slot].poison
          || slot_nxt[beat.win_slot].reason == ERR_ACC_ECC)) begin
        slot_nxt[beat.win_slot].poison = 1'b1;
        slot_nxt[beat.win_slot].reason = beat.reason;
        slot_nxt[beat.win_slot].index  = beat.index;
      end
      if (beat_is_row && beat.last_chunk) begin
        slot_nxt[beat.win_slot].has_data = 1'b1;
        slot_nxt[beat.win_slot].count = beat_count + 1'b1;
      end

      // Row bag: the row number unless poisoned, and the momentum from the last beat
      slot_nxt[beat.win_slot].row_bag = beat.row_bag;
      if (beat.row_bag && beat_is_row && !slot_nxt[beat.win_slot].poison) begin
        slot_nxt[beat.win_slot].index = beat.index;
      end
      if (beat.row_bag && beat_is_row && beat.last_chunk) begin
        slot_nxt[beat.win_slot].momentum = beat.weight;
      end
      if (beat_closes) begin
        slot_nxt[beat.win_slot].closing = 1'b1;
        slot_nxt[beat.win_slot].job_slot = beat.job_slot;
        slot_nxt[beat.win_slot].bag = beat.bag;
        slot_nxt[beat.win_slot].last_chunk = CHUNK_W'(beat_dim_last >> LANE_COUNT_W);
        slot_nxt[beat.win_slot].last_lanes = LANE_COUNT_W'(beat_dim);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_r <= '0;
    end else begin
      slot_r <= slot_nxt;
    end
  end

`ifndef SYNTHESIS
  // The accumulator is never read where a write is still on its way. The
  // hazard is a net of its own so that every simulator samples the pipeline
  // registers before the edge, as it does for a signal in the property.
  logic read_hazard;
  assign read_hazard = acc_re && write_pending(acc_raddr);

  a_no_read_after_pending_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !read_hazard);

  // Writes leave exactly when the FMA lanes say so
  a_write_matches_fma :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) acc_we == lane_valid_out[0]);

  // A closing slot takes no beat of the next bag
  a_closing_slot_blocked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (take_beat && !beat.eoj) |-> !slot_r[beat.win_slot].closing);

  // Only a bag with data reads its accumulator
  a_read_has_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      acc_re |-> slot_r[acc_raddr[ACC_ADDR_W-1-:WINDOW_W]].has_data);

  a_close_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) close_push |-> !close_full);

  a_err_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) err_push |-> !err_full);

  a_close_head_closing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (issue_close && !close_head.is_eoj) |-> slot_r[close_head.win_slot].closing);

  a_beat_handshake :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_beat_valid && !o_beat_ready) |=> i_beat_valid && $stable(
      i_beat
  ));

  a_final_handshake :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_final_valid && !i_final_ready) |=> o_final_valid && $stable(
      o_final
  ));

  // A row cause, once held, stays until the slot closes
  for (genvar slot = 0; slot < WINDOW_SLOTS; slot++) begin : g_row_cause
    a_row_cause_kept :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        slot_r[slot].poison && slot_r[slot].reason != ERR_ACC_ECC
        |=> !slot_r[slot].poison || slot_r[slot].reason == $past(
        slot_r[slot].reason
    ));
  end

  // A row bag is one row, or one poisoned marker, stored without arithmetic
  a_row_bag_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take_beat && !beat.eoj && beat.row_bag |-> beat.first_row && beat.last_row
      && (!beat.no_row || beat.poison) && i_job_ctx[beat.job_slot].update);

  a_row_bag_copied :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue_valid && issue_op.kind == OP_ROW && issue_op.row_bag |-> !issue_op.read
      && issue_op.maximum);

  a_bag_kind_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take_beat && !beat.eoj && (slot_r[beat.win_slot].has_data || slot_r[beat.win_slot].poison)
      |-> slot_r[beat.win_slot].row_bag == beat.row_bag);

  a_err_handshake :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_err_valid && !i_err_ready) |=> o_err_valid && $stable(
      o_err_event
  ));
`endif

endmodule
