// Turns rows in the ROB into beats of 32 FP32 lanes. A reader streams slots in
// allocation order, two a cycle, into a 16-sector buffer and releases them as
// they land. A walker cuts each row into 128-byte windows at any 4-byte offset,
// and nh_deq_lanes converts them. The scale and bias of an INT8 or INT4 row are
// taken from the buffer before the row starts, so rows follow without a gap.
// A row bag's row of an UPDATE is FP32, and its momentum word, just past the
// elements, leaves in the weight field of the row's last beat.
module nh_deq
  import nh_pkg::*;
  import nh_deq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Jobs
    input job_ctx_t [NUM_JOB_SLOTS-1:0] i_job_ctx,

    // Row metadata
    input  logic      i_meta_valid,
    output logic      o_meta_ready,
    input  row_meta_t i_meta,

    // ROB; o_rd_pair reads o_rd_slot + 1 as well
    input  logic    [ ROB_SLOTS-1:0]               i_slot_filled,
    output logic                                   o_rd_valid,
    output logic                                   o_rd_pair,
    output logic    [ROB_SLOT_W-1:0]               o_rd_slot,
    input  logic                                   i_rd_valid,
    input  logic    [           1:0][SECTOR_W-1:0] i_rd_data,
    input  rd_err_e [           1:0]               i_rd_err,
    input  logic    [           1:0]               i_rd_ecc_double,
    output logic    [           1:0]               o_release_count,

    // Lane beats
    output logic       o_beat_valid,
    input  logic       i_beat_ready,
    output lane_beat_t o_beat,

    // Errors
    output logic       o_err_valid,
    input  logic       i_err_ready,
    output err_event_t o_err_event
);

  localparam int ERR_DEPTH = 2;
  localparam int BYTE_W = 8;
  localparam int NIBBLE_W = 4;

  function automatic logic seq_reached(input logic [SEQ_W-1:0] now, input logic [SEQ_W-1:0] mark);
    logic [SEQ_W-1:0] gap;
    gap = now - mark;
    return !gap[SEQ_W-1];
  endfunction

  logic running_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r <= 1'b0;
    end else begin
      running_r <= 1'b1;
    end
  end

  // Pipeline holds
  logic                           hold_out;
  logic                           hold_front;
  logic                           err_block;

  // Row layouts per job slot, registered from the descriptor snapshot. An
  // UPDATE reads FP32 gradient rows and, for its row bags, FP32 trained rows
  // with their momentum word.
  row_shape_t [NUM_JOB_SLOTS-1:0] shape_r;
  row_shape_t [NUM_JOB_SLOTS-1:0] row_bag_shape_r;

  always_ff @(posedge i_clk) begin
    for (int slot = 0; slot < NUM_JOB_SLOTS; slot++) begin
      shape_r[slot] <= row_shape(
          i_job_ctx[slot].update ? FMT_FP32 : i_job_ctx[slot].tdesc.fmt,
          i_job_ctx[slot].tdesc.dim,
          1'b0
      );
      row_bag_shape_r[slot] <= row_shape(FMT_FP32, i_job_ctx[slot].tdesc.dim, 1'b1);
    end
  end

  // Row intake
  row_shape_t                            meta_shape;
  row_t                                  meta_row;
  logic       [               POS_W-1:0] row_pos;
  logic                                  meta_push_ready;
  logic       [$clog2(META_DEPTH+1)-1:0] meta_count;
  logic                                  meta_empty;
  logic                                  meta_full;
  logic                                  meta_fire;
  logic       [               SEQ_W-1:0] push_seq_r;

  always_comb begin
    meta_shape = i_meta.row_bag ? row_bag_shape_r[i_meta.job_slot] : shape_r[i_meta.job_slot];
    row_pos = {push_seq_r, i_meta.start};

    meta_row.job_slot = i_meta.job_slot;
    meta_row.win_slot = i_meta.win_slot;
    meta_row.bag = i_meta.bag;
    meta_row.index = i_meta.index;
    meta_row.weight = i_meta.weight;
    meta_row.first = i_meta.first;
    meta_row.last = i_meta.last;
    meta_row.no_row = i_meta.no_row;
    meta_row.poison = i_meta.poison;
    meta_row.reason = i_meta.reason;
    meta_row.eoj = i_meta.eoj;
    meta_row.row_bag = i_meta.row_bag;
    meta_row.data_row = !i_meta.no_row && !i_meta.eoj;
    meta_row.fmt = meta_row.data_row ? meta_shape.fmt : FMT_FP32;
    meta_row.last_chunk = meta_shape.last_chunk;
    meta_row.last_lanes_m1 = meta_shape.last_lanes_m1;
    meta_row.last_bytes = meta_shape.last_bytes;
    meta_row.start_pos = row_pos;
    meta_row.need_pos = row_pos + POS_W'(meta_shape.first_end);
    meta_row.end_seq = push_seq_r + (meta_row.data_row ? SEQ_W'(i_meta.sectors) : '0);
    meta_row.scale_pos = row_pos + POS_W'(meta_shape.scale_offset);
  end

  assign o_meta_ready = running_r && meta_push_ready;
  assign meta_fire = i_meta_valid && o_meta_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      push_seq_r <= '0;
    end else if (meta_fire) begin
      push_seq_r <= meta_row.end_seq;
    end
  end

  row_t meta_head;
  logic meta_head_valid;
  logic p_load;

  nh_fifo #(
      .WIDTH($bits(row_t)),
      .DEPTH(META_DEPTH)
  ) u_meta_fifo (
      .i_clk,
      .i_rst_n,
      .i_push_valid(i_meta_valid && running_r),
      .o_push_ready(meta_push_ready),
      .i_push_data (meta_row),
      .o_pop_valid (meta_head_valid),
      .i_pop_ready (p_load),
      .o_pop_data  (meta_head),
      .o_count     (meta_count),
      .o_empty     (meta_empty),
      .o_full      (meta_full)
  );

  // ROB reads, in slot order, as far as the buffer has room
  logic [     SEQ_W-1:0] rd_seq_r;
  logic [     SEQ_W-1:0] wr_seq_r;
  logic [     SEQ_W-1:0] free_seq_r;
  logic [     SEQ_W-1:0] rd_pending;
  logic [     SEQ_W-1:0] buf_used;
  logic [ROB_SLOT_W-1:0] rd_slot_second;
  logic                  rd_valid_s1_r;
  logic                  rd_pair_s1_r;
  logic                  rd_valid_s2_r;
  logic                  rd_pair_s2_r;
  logic                  ret_second;

  always_comb begin
    rd_pending = push_seq_r - rd_seq_r;
    buf_used = rd_seq_r - free_seq_r;
    rd_slot_second = rd_seq_r[ROB_SLOT_W-1:0] + 1'b1;
    o_rd_slot = rd_seq_r[ROB_SLOT_W-1:0];
    o_rd_valid = rd_pending != '0 && int'(buf_used) < BUF_SECTORS
        && i_slot_filled[rd_seq_r[ROB_SLOT_W-1:0]];
    o_rd_pair = o_rd_valid && int'(rd_pending) >= 2 && int'(buf_used) < BUF_SECTORS - 1
        && i_slot_filled[rd_slot_second];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_seq_r <= '0;
      rd_valid_s1_r <= 1'b0;
      rd_pair_s1_r <= 1'b0;
      rd_valid_s2_r <= 1'b0;
      rd_pair_s2_r <= 1'b0;
    end else begin
      rd_seq_r <= rd_seq_r + SEQ_W'(o_rd_valid) + SEQ_W'(o_rd_pair);
      rd_valid_s1_r <= o_rd_valid;
      rd_pair_s1_r <= o_rd_pair;
      rd_valid_s2_r <= rd_valid_s1_r;
      rd_pair_s2_r <= rd_pair_s1_r;
    end
  end

  // Slots are released as their data lands in the buffer
  assign ret_second = i_rd_valid && rd_pair_s2_r;
  assign o_release_count = 2'(i_rd_valid) + 2'(ret_second);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_seq_r <= '0;
    end else begin
      wr_seq_r <= wr_seq_r + SEQ_W'(o_release_count);
    end
  end

  // Sector buffer
  logic        [BUF_SECTORS-1:0][SECTOR_W-1:0] buf_data_r;
  err_reason_e [BUF_SECTORS-1:0]               buf_reason_r;
  logic        [  BUF_IDX_W-1:0]               wr_idx;
  logic        [  BUF_IDX_W-1:0]               wr_idx_second;

  assign wr_idx = wr_seq_r[BUF_IDX_W-1:0];
  assign wr_idx_second = wr_idx + 1'b1;

  always_ff @(posedge i_clk) begin
    for (int entry = 0; entry < BUF_SECTORS; entry++) begin
      if (i_rd_valid && int'(wr_idx) == entry) begin
        buf_data_r[entry]   <= i_rd_data[0];
        buf_reason_r[entry] <= sector_reason(i_rd_err[0], i_rd_ecc_double[0]);
      end else if (ret_second && int'(wr_idx_second) == entry) begin
        buf_data_r[entry]   <= i_rd_data[1];
        buf_reason_r[entry] <= sector_reason(i_rd_err[1], i_rd_ecc_double[1]);
      end
    end
  end

  // Scale and bias, taken once the whole quantized row is in the buffer
  row_t                   p_row_r;
  quant_t                 p_quant_r;
  logic                   p_valid_r;
  quant_t                 head_quant;
  logic                   head_ready;
  logic                   walker_take;
  logic   [BUF_IDX_W-1:0] scale_idx;
  logic   [BUF_IDX_W-1:0] bias_idx;
  logic   [   WORD_W-1:0] scale_word;
  logic   [   WORD_W-1:0] bias_word;

  always_comb begin
    scale_idx = meta_head.scale_pos[SECTOR_OFFSET_W+:BUF_IDX_W];
    scale_word = meta_head.scale_pos[2+:WORD_W];
    bias_word = scale_word + 1'b1;
    bias_idx = scale_idx + BUF_IDX_W'(scale_word == '1);
    head_quant.scale = buf_data_r[scale_idx][scale_word*FP_W+:FP_W];
    head_quant.bias = buf_data_r[bias_idx][bias_word*FP_W+:FP_W];
    head_ready = meta_head_valid && (!meta_head.data_row || !is_quantized(meta_head.fmt) ||
                                     seq_reached(wr_seq_r, meta_head.end_seq));
    p_load = head_ready && (!p_valid_r || walker_take);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p_valid_r <= 1'b0;
    end else if (p_load) begin
      p_valid_r <= 1'b1;
    end else if (walker_take) begin
      p_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (p_load) begin
      p_row_r   <= meta_head;
      p_quant_r <= head_quant;
    end
  end

  // Walker: one beat a cycle, each waiting for its last sector
  row_t                         cur_r;
  quant_t                       cur_quant_r;
  logic                         cur_valid_r;
  logic      [     CHUNK_W-1:0] chunk_r;
  logic      [       POS_W-1:0] pos_r;
  logic      [       POS_W-1:0] need_r;
  logic      [BEAT_BYTES_W-1:0] cur_beat_bytes;
  logic                         cur_last;
  logic                         cur_ready;
  logic                         walker_emit;
  logic      [       POS_W-1:0] pos_next;
  logic      [       POS_W-1:0] need_next;
  logic      [       SEQ_W-1:0] pos_seq;
  logic      [       SEQ_W-1:0] need_seq;
  beat_ctl_t                    walk_ctl;
  beat_src_t                    walk_src;

  always_comb begin
    cur_beat_bytes = beat_bytes(cur_r.fmt);
    cur_last = !cur_r.data_row || chunk_r == cur_r.last_chunk;
    pos_seq = pos_r[POS_W-1:SECTOR_OFFSET_W];
    need_seq = need_r[POS_W-1:SECTOR_OFFSET_W];
    cur_ready = !cur_r.data_row || (need_seq != wr_seq_r && seq_reached(wr_seq_r, need_seq));
    walker_emit = cur_valid_r && cur_ready && !hold_front;
    walker_take = p_valid_r && (!cur_valid_r || (walker_emit && cur_last));
    pos_next = pos_r + POS_W'(cur_beat_bytes);
    need_next = need_r + POS_W'((chunk_r + 1'b1 == cur_r.last_chunk) ? cur_r.last_bytes
        : cur_beat_bytes);

    walk_ctl.job_slot = cur_r.job_slot;
    walk_ctl.win_slot = cur_r.win_slot;
    walk_ctl.bag = cur_r.bag;
    walk_ctl.index = cur_r.index;
    walk_ctl.weight = cur_r.weight;
    walk_ctl.first = cur_r.first;
    walk_ctl.last = cur_r.last;
    walk_ctl.no_row = cur_r.no_row;
    walk_ctl.poison = cur_r.poison;
    walk_ctl.reason = cur_r.reason;
    walk_ctl.eoj = cur_r.eoj;
    walk_ctl.row_bag = cur_r.row_bag;
    walk_ctl.data_row = cur_r.data_row;
    walk_ctl.fmt = cur_r.fmt;
    walk_ctl.quant = cur_quant_r;
    walk_ctl.chunk = chunk_r;
    walk_ctl.last_chunk = cur_last;
    for (int lane = 0; lane < LANES; lane++) begin
      walk_ctl.lane_valid[lane] = cur_r.data_row
          && (!cur_last || lane <= int'(cur_r.last_lanes_m1));
    end

    walk_src.first = pos_seq[BUF_IDX_W-1:0];
    walk_src.word = pos_r[2+:WORD_W];
    walk_src.sectors = cur_last ? 2'(cur_r.end_seq - pos_seq) : 2'(need_seq - pos_seq + 1'b1);
    walk_src.retire = cur_r.data_row;
    walk_src.retire_seq = cur_last ? cur_r.end_seq : pos_next[POS_W-1:SECTOR_OFFSET_W];
    walk_src.momentum_word = WINDOW_WORD_W'(pos_r[2+:WORD_W]) + WINDOW_WORD_W'(cur_r.last_lanes_m1)
        + 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_valid_r <= 1'b0;
      chunk_r <= '0;
      pos_r <= '0;
      need_r <= '0;
    end else if (walker_take) begin
      cur_valid_r <= 1'b1;
      chunk_r <= '0;
      pos_r <= p_row_r.start_pos;
      need_r <= p_row_r.need_pos;
    end else if (walker_emit) begin
      cur_valid_r <= !cur_last;
      chunk_r <= chunk_r + 1'b1;
      pos_r <= pos_next;
      need_r <= need_next;
    end
  end

  always_ff @(posedge i_clk) begin
    if (walker_take) begin
      cur_r <= p_row_r;
      cur_quant_r <= p_quant_r;
    end
  end

  // Window stage: three sectors from the beat's first, shifted to its first word
  logic                                                    s1_valid_r;
  beat_ctl_t                                               s1_ctl_r;
  beat_src_t                                               s1_src_r;
  logic        [WINDOW_SECTORS*SECTOR_WORDS-1:0][FP_W-1:0] s1_words;
  logic        [                LANE_DATA_W-1:0]           s1_window;
  logic        [                LANE_DATA_W-1:0]           s1_data;
  logic        [           2**WINDOW_WORD_W-1:0][FP_W-1:0] s1_momentum_words;
  logic        [                       FP_W-1:0]           s1_momentum;
  err_reason_e                                             s1_reason;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else if (!hold_front) begin
      s1_valid_r <= walker_emit;
    end
  end

  always_ff @(posedge i_clk) begin
    if (walker_emit) begin
      s1_ctl_r <= walk_ctl;
      s1_src_r <= walk_src;
    end
  end

  always_comb begin
    for (int sector = 0; sector < WINDOW_SECTORS; sector++) begin
      s1_words[sector*SECTOR_WORDS+:SECTOR_WORDS] = buf_data_r[s1_src_r.first+BUF_IDX_W'(sector)];
    end
    for (int word = 0; word < LANES; word++) begin
      s1_window[word*FP_W+:FP_W] = s1_words[int'(s1_src_r.word)+word];
    end
    s1_momentum_words = (2 ** WINDOW_WORD_W * FP_W)'(s1_words);
    s1_momentum = s1_momentum_words[s1_src_r.momentum_word];

    // INT4 nibbles go to a byte each here, which keeps a select off the dequantizer's first stage
    s1_data = s1_window;
    if (s1_ctl_r.fmt == FMT_INT4) begin
      for (int lane = 0; lane < LANES; lane++) begin
        s1_data[lane*BYTE_W+:BYTE_W] = BYTE_W'(s1_window[lane*NIBBLE_W+:NIBBLE_W]);
      end
    end

    // The first failed sector of the beat gives the reason
    s1_reason = ERR_NONE;
    for (int sector = WINDOW_SECTORS - 1; sector >= 0; sector--) begin
      if (s1_ctl_r.data_row && sector < int'(s1_src_r.sectors)
          && buf_reason_r[s1_src_r.first+BUF_IDX_W'(sector)] != ERR_NONE) begin
        s1_reason = buf_reason_r[s1_src_r.first+BUF_IDX_W'(sector)];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_seq_r <= '0;
    end else if (!hold_front && s1_valid_r && s1_src_r.retire) begin
      free_seq_r <= s1_src_r.retire_seq;
    end
  end

  // Convert stage: row poison, error record, lanes
  logic                                  s2_valid_r;
  beat_ctl_t                             s2_ctl_r;
  logic        [        LANE_DATA_W-1:0] s2_window_r;
  err_reason_e                           s2_reason_r;
  logic        [               FP_W-1:0] s2_momentum_r;
  logic                                  acc_failed_r;
  err_reason_e                           acc_reason_r;
  logic                                  row_failed;
  err_reason_e                           row_reason;
  logic                                  needs_record;
  logic                                  err_push_ready;
  logic        [$clog2(ERR_DEPTH+1)-1:0] err_count;
  logic                                  err_empty;
  logic                                  err_full;
  err_event_t                            record;
  lane_beat_t                            s2_beat;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else if (!hold_front) begin
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!hold_front && s1_valid_r) begin
      s2_ctl_r <= s1_ctl_r;
      s2_window_r <= s1_data;
      s2_reason_r <= s1_reason;
      s2_momentum_r <= s1_momentum;
    end
  end

  always_comb begin
    if (s2_ctl_r.chunk != '0 && acc_failed_r) begin
      row_failed = 1'b1;
      row_reason = acc_reason_r;
    end else begin
      row_failed = s2_reason_r != ERR_NONE;
      row_reason = s2_reason_r;
    end
    needs_record = s2_valid_r && s2_ctl_r.data_row && s2_ctl_r.last_chunk && row_failed;
    err_block = needs_record && !err_push_ready;
    hold_out = o_beat_valid && !i_beat_ready;
    hold_front = hold_out || err_block;

    record.reason = row_reason;
    record.queue = i_job_ctx[s2_ctl_r.job_slot].queue;
    record.job_tag = i_job_ctx[s2_ctl_r.job_slot].tag;
    record.bag = s2_ctl_r.bag;
    record.table_id = i_job_ctx[s2_ctl_r.job_slot].table_id;
    record.index = s2_ctl_r.index;
    record.row_bag = s2_ctl_r.row_bag;

    s2_beat.data = s2_window_r;
    s2_beat.lane_valid = s2_ctl_r.lane_valid;
    s2_beat.chunk = s2_ctl_r.chunk;
    s2_beat.last_chunk = s2_ctl_r.last_chunk;
    s2_beat.weight = (s2_ctl_r.row_bag && s2_ctl_r.last_chunk) ? s2_momentum_r : s2_ctl_r.weight;
    s2_beat.job_slot = s2_ctl_r.job_slot;
    s2_beat.win_slot = s2_ctl_r.win_slot;
    s2_beat.bag = s2_ctl_r.bag;
    s2_beat.index = s2_ctl_r.index;
    s2_beat.first_row = s2_ctl_r.first;
    s2_beat.last_row = s2_ctl_r.last;
    s2_beat.no_row = s2_ctl_r.no_row;
    s2_beat.poison = s2_ctl_r.poison || row_failed;
    s2_beat.reason = s2_ctl_r.poison ? s2_ctl_r.reason : row_reason;
    s2_beat.eoj = s2_ctl_r.eoj;
    s2_beat.row_bag = s2_ctl_r.row_bag;
  end

  // Failures so far in the row, carried from beat to beat
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_failed_r <= 1'b0;
      acc_reason_r <= ERR_NONE;
    end else if (!hold_front && s2_valid_r && s2_ctl_r.data_row) begin
      acc_failed_r <= row_failed;
      acc_reason_r <= row_reason;
    end
  end

  nh_fifo #(
      .WIDTH($bits(err_event_t)),
      .DEPTH(ERR_DEPTH)
  ) u_err_fifo (
      .i_clk,
      .i_rst_n,
      .i_push_valid(needs_record && !hold_front),
      .o_push_ready(err_push_ready),
      .i_push_data (record),
      .o_pop_valid (o_err_valid),
      .i_pop_ready (i_err_ready),
      .o_pop_data  (o_err_event),
      .o_count     (err_count),
      .o_empty     (err_empty),
      .o_full      (err_full)
  );

  nh_deq_lanes u_lanes (
      .i_clk,
      .i_rst_n,
      .i_hold (hold_out),
      .i_valid(s2_valid_r && !err_block),
      .i_beat (s2_beat),
      .i_fmt  (s2_ctl_r.fmt),
      .i_quant(s2_ctl_r.quant),
      .o_valid(o_beat_valid),
      .o_beat (o_beat)
  );

  // The walker takes its byte positions from p_row_r; the FIFO flags are not needed
  logic unused_deq;
  assign unused_deq = ^{cur_r.start_pos, cur_r.need_pos, cur_r.scale_pos, meta_count, meta_empty,
      meta_full, err_count, err_empty, err_full};

`ifndef SYNTHESIS
  logic [SEQ_W-1:0] buf_landed;
  assign buf_landed = wr_seq_r - free_seq_r;

  logic                 meta_update;
  row_fmt_e             meta_table_fmt;
  row_fmt_e             meta_fmt;
  logic     [DIM_W-1:0] meta_dim;
  logic     [     11:0] meta_span;
  assign meta_update = i_job_ctx[i_meta.job_slot].update;
  assign meta_table_fmt = i_job_ctx[i_meta.job_slot].tdesc.fmt;
  assign meta_dim = i_job_ctx[i_meta.job_slot].tdesc.dim;
  assign meta_fmt = meta_update ? FMT_FP32 : meta_table_fmt;
  assign meta_span = 12'(i_meta.start) + row_bytes(
      meta_fmt, meta_dim
  ) + (i_meta.row_bag ? 12'd4 : 12'd0);

  // The row layout is registered, so a slot's descriptor must hold a cycle before its rows
  a_shape_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      meta_fire && meta_row.data_row |-> meta_shape == row_shape(
      meta_fmt, meta_dim, i_meta.row_bag
  ))
  else $error("nh_deq: row of job slot %0d in the cycle its descriptor changed", i_meta.job_slot);

  a_row_bag_update :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      meta_fire && i_meta.row_bag && !i_meta.eoj |-> meta_update && meta_table_fmt == FMT_FP32)
  else $error("nh_deq: row bag row outside an FP32 UPDATE");

  // The momentum word lies in the sectors that the row's last beat covers
  a_momentum_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s1_valid_r && s1_ctl_r.data_row && s1_ctl_r.row_bag && s1_ctl_r.last_chunk
      |-> int'(s1_src_r.momentum_word) < int'(s1_src_r.sectors) * SECTOR_WORDS)
  else $error("nh_deq: momentum word %0d outside the beat's sectors", s1_src_r.momentum_word);

  a_meta_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_meta_valid && !o_meta_ready |=> i_meta_valid && $stable(
      i_meta
  ))
  else $error("nh_deq: row metadata dropped or changed while waiting");

  a_meta_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      meta_fire && meta_row.data_row |-> i_meta.rob_slot == push_seq_r[ROB_SLOT_W-1:0])
  else $error("nh_deq: row at ROB slot %0d, expected %0d", i_meta.rob_slot, push_seq_r);

  a_meta_sectors :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      meta_fire && meta_row.data_row |-> 12'(i_meta.sectors) == (meta_span + 12'd63) >> 6)
  else $error("nh_deq: row of %0d sectors, expected %0d", i_meta.sectors, (meta_span + 63) >> 6);

  a_meta_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      meta_fire && meta_row.data_row |-> i_meta.start[1:0] == 2'b00)
  else $error("nh_deq: row start %0d not a multiple of 4", i_meta.start);

  a_beat_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_beat_valid && !i_beat_ready |=> o_beat_valid && $stable(
      o_beat
  ))
  else $error("nh_deq: beat dropped or changed while waiting");

  a_err_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_err_valid && !i_err_ready |=> o_err_valid && $stable(
      o_err_event
  ))
  else $error("nh_deq: error record dropped or changed while waiting");

  a_read_filled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_rd_valid |-> i_slot_filled[o_rd_slot])
      and (o_rd_pair |-> o_rd_valid && i_slot_filled[rd_slot_second]))
  else $error("nh_deq: read of an unfilled slot at %0d", o_rd_slot);

  a_read_return :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_valid == rd_valid_s2_r)
  else $error("nh_deq: ROB read data out of step");

  a_buffer_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(buf_used) <= BUF_SECTORS && buf_landed <= buf_used)
  else $error("nh_deq: sector buffer over its size");

  a_beat_in_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cur_valid_r && cur_r.data_row |-> !seq_reached(
      need_seq, cur_r.end_seq
  ) && seq_reached(
      need_seq, pos_seq
  ) && seq_reached(
      pos_seq, free_seq_r
  ))
  else $error("nh_deq: beat reaches outside its row");

  a_window_sectors :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s1_valid_r && s1_src_r.retire |-> s1_src_r.sectors != 2'd0)
  else $error("nh_deq: beat covers no sector");

  // Reset edges gone by, so the check skips the flops' power-up values. Two are
  // counted because a simulator may see an edge as the clock takes its first value.
  logic [1:0] reset_edges;
  initial reset_edges = '0;
  always @(posedge i_clk) reset_edges <= !i_rst_n ? reset_edges + {1'b0, reset_edges != 2'd3} : '0;

  a_no_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n && reset_edges >= 2'd2 |-> !o_meta_ready
      && !o_beat_valid && !o_err_valid)
  else $error("nh_deq: ready or valid high in reset");
`endif

endmodule
