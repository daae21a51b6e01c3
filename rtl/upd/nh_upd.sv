// Update unit of the training path
//
// Final beats of forward jobs and end-of-job beats pass through in order. For
// each UPDATE entry we store G(u) and W(u) in the update buffer, sum the
// squares of G as it arrives, run the scalar chain once S and W(u) are in,
// check every buffer word of the entry, and then read G and w back half a
// beat a cycle through 16 FMA lanes to send one training row to nh_fin.
module nh_upd
  import nh_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input job_ctx_t [NUM_JOB_SLOTS-1:0] i_job_ctx,

    // Final beats from nh_red
    input  logic        i_final_valid,
    output logic        o_final_ready,
    input  final_beat_t i_final,

    // Final beats and training rows to nh_fin
    output logic        o_final_valid,
    input  logic        i_final_ready,
    output final_beat_t o_final,

    // Errors and ECC of the update buffer
    output logic        o_err_valid,
    input  logic        i_err_ready,
    output err_event_t  o_err_event,
    output ecc_count_t  o_ecc_count,
    input  ecc_inject_t i_ecc_inject,
    output logic        o_ecc_inject_done
);

  localparam int ENTRY_SLOTS = 16;
  localparam int ENTRY_W = $clog2(ENTRY_SLOTS);
  localparam int PTR_W = ENTRY_W + 1;
  localparam int BUF_DEPTH = UPD_BUF_BEATS / 2;
  localparam int BUF_ADDR_W = $clog2(BUF_DEPTH);
  localparam int BUF_COUNT_W = BUF_ADDR_W + 1;
  localparam int DATA_W = LANES * FP_W;
  localparam int GRANULE_W = 64;
  localparam int SINGLE_COUNT_W = $clog2(DATA_W / GRANULE_W + 1);
  localparam int LANE_COUNT_W = $clog2(LANES);
  localparam int ROW_QUEUE_DEPTH = 6;
  localparam int ROW_COUNT_W = $clog2(ROW_QUEUE_DEPTH + 1);
  localparam int ERR_QUEUE_DEPTH = 4;
  localparam int ERR_COUNT_W = $clog2(ERR_QUEUE_DEPTH + 1);

  typedef logic [LANES-1:0][FP_W-1:0] lanes_t;

  // An entry as it stands once W(u) has closed; the cause is G's before W's
  typedef struct packed {
    logic [JOB_SLOT_W-1:0] job_slot;
    logic [BAG_W-1:0]      bag;
    logic [BUF_ADDR_W-1:0] base;
    logic [CHUNK_W-1:0]    last_chunk;
    logic                  poison;
    err_reason_e           reason;
    logic [INDEX_W-1:0]    index;
    logic                  row_bag;
  } entry_t;

  typedef struct packed {
    logic [ENTRY_W-1:0] tag;
    logic [CHUNK_W-1:0] chunk;
    logic               last;
  } read_info_t;

  // Input routing
  logic                     in_update;
  logic                     in_pass;
  logic                     in_grad;
  logic                     in_row;
  logic                     pass_ok;
  logic                     grad_ok;
  logic                     take_pass;
  logic                     take_grad;
  logic                     take_row;
  lanes_t                   in_data;

  logic   [      PTR_W-1:0] alloc_ptr_r;
  logic   [      PTR_W-1:0] free_ptr_r;
  logic                     entries_full;
  logic   [      PTR_W-1:0] pending_rows_r;
  logic                     skid_ready;
  logic                     row_queue_valid;
  logic   [BUF_COUNT_W-1:0] buf_used_r;

  assign in_update = i_job_ctx[i_final.job_slot].update;
  assign in_pass = i_final.eoj || !in_update;
  assign in_grad = !in_pass && !i_final.row_bag;
  assign in_row = !in_pass && i_final.row_bag;
  assign entries_full = (alloc_ptr_r[ENTRY_W] != free_ptr_r[ENTRY_W]) &&
      (alloc_ptr_r[ENTRY_W-1:0] == free_ptr_r[ENTRY_W-1:0]);

  // A passing beat waits until every entry closed before it has left
  assign pass_ok = (pending_rows_r == '0) && skid_ready;
  assign grad_ok = (buf_used_r != BUF_COUNT_W'(BUF_DEPTH)) &&
      ((i_final.chunk != '0) || !entries_full);

  always_comb begin
    if (in_pass) begin
      o_final_ready = pass_ok;
    end else if (in_grad) begin
      o_final_ready = grad_ok;
    end else begin
      o_final_ready = 1'b1;
    end
  end

  assign take_pass = i_final_valid && in_pass && pass_ok;
  assign take_grad = i_final_valid && in_grad && grad_ok;
  assign take_row  = i_final_valid && in_row;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      in_data[lane] = i_final.lane_valid[lane] ? i_final.data[lane] : '0;
    end
  end

  // Open entry
  entry_t                  open_r;
  logic                    open_grad_done_r;
  logic   [   ENTRY_W-1:0] open_tag;
  logic                    row_closes;
  logic   [BUF_ADDR_W-1:0] buf_wr_ptr_r;
  entry_t                  closed_entry;

  assign open_tag   = alloc_ptr_r[ENTRY_W-1:0];
  assign row_closes = take_row && i_final.last_chunk;

  always_ff @(posedge i_clk) begin
    if (take_grad && i_final.chunk == '0) begin
      open_r.job_slot <= i_final.job_slot;
      open_r.bag <= i_final.bag;
      open_r.base <= buf_wr_ptr_r;
      open_r.poison <= i_final.poison;
      open_r.reason <= i_final.reason;
      open_r.index <= i_final.index;
      open_r.row_bag <= 1'b0;
    end
    if (take_grad && i_final.last_chunk) begin
      open_r.last_chunk <= i_final.chunk;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_grad_done_r <= 1'b0;
    end else if (take_grad) begin
      open_grad_done_r <= i_final.last_chunk;
    end else if (row_closes) begin
      open_grad_done_r <= 1'b0;
    end
  end

  always_comb begin
    closed_entry = open_r;
    if (!open_r.poison) begin
      closed_entry.poison  = i_final.poison;
      closed_entry.reason  = i_final.reason;
      closed_entry.index   = i_final.index;
      closed_entry.row_bag = 1'b1;
    end
  end

  // Intake register: the buffer writes and the squares start from flops
  logic                    write_grad_r;
  logic                    write_row_r;
  logic   [BUF_ADDR_W-1:0] write_addr_r;
  lanes_t                  write_data_r;
  logic   [   CHUNK_W-1:0] write_chunk_r;
  logic                    write_last_r;
  logic   [   ENTRY_W-1:0] write_tag_r;
  logic   [BUF_ADDR_W-1:0] row_waddr;
  logic   [     PTR_W-1:0] closed_ptr_r;

  assign row_waddr = open_r.base + BUF_ADDR_W'(i_final.chunk);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_grad_r <= 1'b0;
      write_row_r  <= 1'b0;
    end else begin
      write_grad_r <= take_grad;
      write_row_r  <= take_row;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take_grad || take_row) begin
      write_addr_r  <= take_grad ? buf_wr_ptr_r : row_waddr;
      write_data_r  <= in_data;
      write_chunk_r <= i_final.chunk;
      write_last_r  <= i_final.last_chunk;
      write_tag_r   <= open_tag;
    end
  end

  // The engines see an entry closed once its last W beat is in the RAM
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      closed_ptr_r <= '0;
    end else begin
      closed_ptr_r <= alloc_ptr_r;
    end
  end

  // Entry table and its flags
  entry_t                   entry_r            [ENTRY_SLOTS];
  logic   [       FP_W-1:0] momentum_r         [ENTRY_SLOTS];
  logic   [       FP_W-1:0] scalar_r           [ENTRY_SLOTS];
  logic   [ENTRY_SLOTS-1:0] sum_ready_r;
  logic   [ENTRY_SLOTS-1:0] scalar_done_r;
  logic   [ENTRY_SLOTS-1:0] checked_r;
  logic   [ENTRY_SLOTS-1:0] buf_bad_r;
  logic   [ENTRY_SLOTS-1:0] buf_bad_row_r;

  logic                     sum_valid;
  logic   [    ENTRY_W-1:0] sum_tag;
  logic   [       FP_W-1:0] sum_value;
  logic                     mult_valid;
  logic   [    ENTRY_W-1:0] mult_tag;
  logic   [       FP_W-1:0] mult_value;
  logic                     new_momentum_valid;
  logic   [    ENTRY_W-1:0] new_momentum_tag;
  logic   [       FP_W-1:0] new_momentum;
  logic                     check_done;
  logic                     check_bad;
  logic                     check_bad_row;
  logic   [    ENTRY_W-1:0] check_done_tag;
  logic                     entry_opens;

  assign entry_opens = take_grad && i_final.chunk == '0;

  always_ff @(posedge i_clk) begin
    if (row_closes) begin
      entry_r[open_tag] <= closed_entry;
      momentum_r[open_tag] <= i_final.momentum;
    end
    if (new_momentum_valid) begin
      momentum_r[new_momentum_tag] <= new_momentum;
    end
    // S waits here for the chain, which later leaves mult in its place
    if (sum_valid) begin
      scalar_r[sum_tag] <= sum_value;
    end
    if (mult_valid) begin
      scalar_r[mult_tag] <= mult_value;
    end
    if (check_bad && !buf_bad_r[check_done_tag]) begin
      buf_bad_row_r[check_done_tag] <= check_bad_row;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sum_ready_r <= '0;
      scalar_done_r <= '0;
      checked_r <= '0;
      buf_bad_r <= '0;
    end else begin
      if (entry_opens) begin
        sum_ready_r[open_tag] <= 1'b0;
        scalar_done_r[open_tag] <= 1'b0;
        checked_r[open_tag] <= 1'b0;
        buf_bad_r[open_tag] <= 1'b0;
      end
      if (sum_valid) begin
        sum_ready_r[sum_tag] <= 1'b1;
      end
      if (mult_valid) begin
        scalar_done_r[mult_tag] <= 1'b1;
      end
      if (check_bad) begin
        buf_bad_r[check_done_tag] <= 1'b1;
      end
      if (check_done) begin
        checked_r[check_done_tag] <= 1'b1;
      end
    end
  end

  // Squares and S
  nh_upd_sum #(
      .LANES (LANES),
      .CHUNKS(CHUNKS),
      .TAG_W (ENTRY_W)
  ) u_sum (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(write_grad_r),
      .i_data (write_data_r),
      .i_chunk(write_chunk_r),
      .i_last (write_last_r),
      .i_tag  (write_tag_r),
      .o_valid(sum_valid),
      .o_tag  (sum_tag),
      .o_sum  (sum_value)
  );

  // Scalar chain, entries in order once S and W(u) are both in
  logic [     PTR_W-1:0] chain_ptr_r;
  logic [   ENTRY_W-1:0] chain_tag;
  logic                  chain_issue;
  logic                  chain_valid_r;
  logic [   ENTRY_W-1:0] chain_tag_r;
  logic [JOB_SLOT_W-1:0] chain_slot_r;
  logic [      FP_W-1:0] chain_sum_r;
  logic [     DIM_W-1:0] chain_dim_r;
  logic [   ENTRY_W-1:0] momentum_tag;
  logic [JOB_SLOT_W-1:0] eps_slot;
  logic [JOB_SLOT_W-1:0] lr_slot;

  assign chain_tag   = chain_ptr_r[ENTRY_W-1:0];
  assign chain_issue = (chain_ptr_r != closed_ptr_r) && sum_ready_r[chain_tag];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chain_ptr_r   <= '0;
      chain_valid_r <= 1'b0;
    end else begin
      chain_ptr_r   <= chain_ptr_r + PTR_W'(chain_issue);
      chain_valid_r <= chain_issue;
    end
  end

  always_ff @(posedge i_clk) begin
    chain_tag_r  <= chain_tag;
    chain_slot_r <= entry_r[chain_tag].job_slot;
    chain_sum_r  <= scalar_r[chain_tag];
    chain_dim_r  <= i_job_ctx[entry_r[chain_tag].job_slot].tdesc.dim;
  end

  nh_upd_scalar #(
      .TAG_W (ENTRY_W),
      .SLOT_W(JOB_SLOT_W),
      .DIM_W (DIM_W)
  ) u_scalar (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_valid             (chain_valid_r),
      .i_tag               (chain_tag_r),
      .i_slot              (chain_slot_r),
      .i_sum               (chain_sum_r),
      .i_dim               (chain_dim_r),
      .o_momentum_tag      (momentum_tag),
      .i_momentum          (momentum_r[momentum_tag]),
      .o_new_momentum_valid(new_momentum_valid),
      .o_new_momentum_tag  (new_momentum_tag),
      .o_new_momentum      (new_momentum),
      .o_eps_slot          (eps_slot),
      .i_eps               (i_job_ctx[eps_slot].eps),
      .o_lr_slot           (lr_slot),
      .i_lr                (i_job_ctx[lr_slot].lr),
      .o_valid             (mult_valid),
      .o_tag               (mult_tag),
      .o_mult              (mult_value)
  );

  // Update buffer
  logic                      buf_re;
  logic   [  BUF_ADDR_W-1:0] buf_raddr;
  lanes_t                    grad_word;
  lanes_t                    row_word;
  logic                      grad_double;
  logic                      row_double;
  logic   [SINGLE_COUNT_W:0] single_total;

  nh_upd_buf #(
      .DEPTH(BUF_DEPTH)
  ) u_buf (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_grad_we        (write_grad_r),
      .i_row_we         (write_row_r),
      .i_waddr          (write_addr_r),
      .i_wdata          (write_data_r),
      .i_ecc_inject     (i_ecc_inject),
      .o_ecc_inject_done(o_ecc_inject_done),
      .i_re             (buf_re),
      .i_raddr          (buf_raddr),
      .o_grad           (grad_word),
      .o_row            (row_word),
      .o_grad_double    (grad_double),
      .o_row_double     (row_double),
      .o_single_count   (single_total)
  );

  // Buffer space, claimed by G beats and returned once an entry is read out
  logic                   out_frees;
  logic [BUF_COUNT_W-1:0] out_free_beats;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      buf_wr_ptr_r <= '0;
      buf_used_r   <= '0;
    end else begin
      if (take_grad) begin
        buf_wr_ptr_r <= buf_wr_ptr_r + 1'b1;
      end
      buf_used_r <= buf_used_r + BUF_COUNT_W'(take_grad) - (out_frees ? out_free_beats : '0);
    end
  end

  // Read port: the output pass first, the check pass in the cycles it leaves
  logic [PTR_W-1:0] check_ptr_r;
  logic [CHUNK_W-1:0] check_chunk_r;
  logic [ENTRY_W-1:0] check_tag;
  logic check_issue;
  logic check_last;
  logic err_space;
  logic [PTR_W-1:0] out_ptr_r;
  logic [CHUNK_W-1:0] out_chunk_r;
  logic [ENTRY_W-1:0] out_tag;
  logic out_issue;
  logic out_issue_r;
  logic out_last;
  logic [ROW_COUNT_W-1:0] row_reserved_r;
  logic row_pop;
  logic [ERR_COUNT_W-1:0] err_count;

  assign out_tag = out_ptr_r[ENTRY_W-1:0];
  assign out_last = out_chunk_r == entry_r[out_tag].last_chunk;
  assign out_issue = (out_ptr_r != closed_ptr_r) && checked_r[out_tag] && scalar_done_r[out_tag]
      && !out_issue_r && (row_reserved_r != ROW_COUNT_W'(ROW_QUEUE_DEPTH));
  assign out_frees = out_issue && out_last;
  assign out_free_beats = BUF_COUNT_W'(entry_r[out_tag].last_chunk) + 1'b1;

  assign check_tag = check_ptr_r[ENTRY_W-1:0];
  assign check_last = check_chunk_r == entry_r[check_tag].last_chunk;
  assign err_space = err_count < ERR_COUNT_W'(ERR_QUEUE_DEPTH - 1);
  assign check_issue = (check_ptr_r != closed_ptr_r) && !out_issue && err_space;

  assign buf_re = out_issue || check_issue;
  assign buf_raddr = out_issue ? entry_r[out_tag].base + BUF_ADDR_W'(out_chunk_r)
                               : entry_r[check_tag].base + BUF_ADDR_W'(check_chunk_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_ptr_r <= '0;
      out_chunk_r <= '0;
      out_issue_r <= 1'b0;
      check_ptr_r <= '0;
      check_chunk_r <= '0;
    end else begin
      out_issue_r <= out_issue;
      if (out_issue) begin
        out_chunk_r <= out_last ? '0 : out_chunk_r + 1'b1;
        out_ptr_r   <= out_ptr_r + PTR_W'(out_last);
      end
      if (check_issue) begin
        check_chunk_r <= check_last ? '0 : check_chunk_r + 1'b1;
        check_ptr_r   <= check_ptr_r + PTR_W'(check_last);
      end
    end
  end

  // Check pass: count and flag every word once. When the G and W words of
  // one chunk are both uncorrectable, only G's record is written, so that
  // the record queue takes at most one push a cycle. Both are counted.
  logic                        check_rd_valid_r;
  logic       [   ENTRY_W-1:0] check_rd_tag_r;
  logic                        check_rd_last_r;
  ecc_count_t                  ecc_count_r;
  logic                        err_push;
  err_event_t                  err_push_event;
  logic       [JOB_SLOT_W-1:0] check_slot;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_rd_valid_r <= 1'b0;
    end else begin
      check_rd_valid_r <= check_issue;
    end
  end

  always_ff @(posedge i_clk) begin
    check_rd_tag_r  <= check_tag;
    check_rd_last_r <= check_last;
  end

  assign check_done_tag = check_rd_tag_r;
  assign check_done = check_rd_valid_r && check_rd_last_r;
  assign check_bad = check_rd_valid_r && (grad_double || row_double);
  assign check_bad_row = !grad_double;
  assign err_push = check_bad;
  assign check_slot = entry_r[check_done_tag].job_slot;
  assign err_push_event = '{
          reason: ERR_ACC_ECC,
          queue: i_job_ctx[check_slot].queue,
          job_tag: i_job_ctx[check_slot].tag,
          bag: entry_r[check_done_tag].bag,
          table_id: i_job_ctx[check_slot].table_id,
          index: '0,
          row_bag: check_bad_row
      };

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ecc_count_r <= '0;
    end else begin
      ecc_count_r <= '0;
      if (check_rd_valid_r) begin
        ecc_count_r.single <= (single_total > 3) ? 2'd3 : 2'(single_total);
        ecc_count_r.double <= 2'(grad_double) + 2'(row_double);
      end
    end
  end

  assign o_ecc_count = ecc_count_r;

  logic unused_err_push_ready;
  logic unused_err_empty;
  logic unused_err_full;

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
      .o_count     (err_count),
      .o_empty     (unused_err_empty),
      .o_full      (unused_err_full)
  );

  // Output pass: G and w of one chunk through the FMA lanes
  logic       out_rd_valid_r;
  read_info_t out_rd_r;
  logic       row_push;
  lanes_t     row_result;
  read_info_t done_info;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_rd_valid_r <= 1'b0;
    end else begin
      out_rd_valid_r <= out_issue;
    end
  end

  always_ff @(posedge i_clk) begin
    out_rd_r <= '{tag: out_tag, chunk: out_chunk_r, last: out_last};
  end

  nh_upd_lanes #(
      .LANES (LANES),
      .INFO_W($bits(read_info_t))
  ) u_lanes (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (out_rd_valid_r),
      .i_grad    (grad_word),
      .i_row     (row_word),
      .i_neg_mult({~scalar_r[out_rd_r.tag][FP_W-1], scalar_r[out_rd_r.tag][FP_W-2:0]}),
      .i_info    (out_rd_r),
      .o_valid   (row_push),
      .o_result  (row_result),
      .o_info    (done_info)
  );

  // Training row beats
  final_beat_t                    row_beat;
  entry_t                         done_entry;
  logic        [LANE_COUNT_W-1:0] last_lanes;
  logic                           unused_done_fields;
  logic                           done_poison;

  assign done_entry = entry_r[done_info.tag];
  assign last_lanes = i_job_ctx[done_entry.job_slot].tdesc.dim[LANE_COUNT_W-1:0];
  assign unused_done_fields = ^{done_entry.base, done_entry.last_chunk};
  assign done_poison = done_entry.poison || buf_bad_r[done_info.tag];

  always_comb begin
    row_beat = '0;
    row_beat.lane_valid = '1;
    if (done_info.last && last_lanes != '0) begin
      row_beat.lane_valid = ({{(LANES - 1) {1'b0}}, 1'b1} << last_lanes) - 1'b1;
    end
    if (!done_poison) begin
      row_beat.data = row_result;
      for (int lane = 0; lane < LANES; lane++) begin
        if (!row_beat.lane_valid[lane]) begin
          row_beat.data[lane] = '0;
        end
      end
    end
    row_beat.chunk = done_info.chunk;
    row_beat.last_chunk = done_info.last;
    row_beat.job_slot = done_entry.job_slot;
    row_beat.bag = done_entry.bag;
    row_beat.count = BAG_LEN_W'(1);
    row_beat.has_data = 1'b1;
    row_beat.poison = done_poison;
    row_beat.momentum = momentum_r[done_info.tag];
    if (done_entry.poison) begin
      row_beat.reason  = done_entry.reason;
      row_beat.index   = done_entry.index;
      row_beat.row_bag = done_entry.row_bag;
    end else if (buf_bad_r[done_info.tag]) begin
      row_beat.reason  = ERR_ACC_ECC;
      row_beat.row_bag = buf_bad_row_r[done_info.tag];
    end else begin
      row_beat.reason = ERR_NONE;
      row_beat.index  = done_entry.index;
    end
  end

  // Rows wait here in entry order; the output pass reserves room first. The
  // upper 16 lanes go in a queue of their own, so that neither array passes
  // the size synthesis keeps in flops.
  localparam int HALF_LANES = LANES / 2;
  localparam int LOW_W = $bits(final_beat_t) - HALF_LANES * FP_W;

  typedef struct packed {
    logic [LANES-1:HALF_LANES][FP_W-1:0] upper;
    logic [LOW_W-1:0]                    rest;
  } row_split_t;

  final_beat_t                   row_queue_data;
  row_split_t                    row_split_out;
  logic        [            1:0] row_push_ready;
  logic                          upper_valid;
  logic        [ROW_COUNT_W-1:0] unused_row_count      [2];
  logic        [            1:0] unused_row_empty;
  logic        [            1:0] unused_row_full;

  // data is the struct's first field, so its upper lanes are the top bits

  nh_fifo #(
      .WIDTH(LOW_W),
      .DEPTH(ROW_QUEUE_DEPTH)
  ) u_row_queue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(row_push),
      .o_push_ready(row_push_ready[0]),
      .i_push_data (LOW_W'(row_beat)),
      .o_pop_valid (row_queue_valid),
      .i_pop_ready (skid_ready),
      .o_pop_data  (row_split_out.rest),
      .o_count     (unused_row_count[0]),
      .o_empty     (unused_row_empty[0]),
      .o_full      (unused_row_full[0])
  );

  nh_fifo #(
      .WIDTH(HALF_LANES * FP_W),
      .DEPTH(ROW_QUEUE_DEPTH)
  ) u_row_queue_upper (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(row_push),
      .o_push_ready(row_push_ready[1]),
      .i_push_data (row_beat.data[LANES-1:HALF_LANES]),
      .o_pop_valid (upper_valid),
      .i_pop_ready (skid_ready),
      .o_pop_data  (row_split_out.upper),
      .o_count     (unused_row_count[1]),
      .o_empty     (unused_row_empty[1]),
      .o_full      (unused_row_full[1])
  );

  always_comb begin
    row_queue_data = final_beat_t'(row_split_out.rest);
    row_queue_data.data[LANES-1:HALF_LANES] = row_split_out.upper;
  end

  assign row_pop = row_queue_valid && skid_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_reserved_r <= '0;
    end else begin
      row_reserved_r <= row_reserved_r + ROW_COUNT_W'(out_issue) - ROW_COUNT_W'(row_pop);
    end
  end

  // Entry pointers: opened and closed by the input, freed by the last beat
  logic row_leaves;

  assign row_leaves = row_pop && row_queue_data.last_chunk;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_ptr_r <= '0;
      free_ptr_r <= '0;
      pending_rows_r <= '0;
    end else begin
      alloc_ptr_r <= alloc_ptr_r + PTR_W'(row_closes);
      free_ptr_r <= free_ptr_r + PTR_W'(row_push && done_info.last);
      pending_rows_r <= pending_rows_r + PTR_W'(row_closes) - PTR_W'(row_leaves);
    end
  end

  // Output: training rows, or a passing beat when no row is due
  nh_skid #(
      .WIDTH($bits(final_beat_t))
  ) u_out_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(row_queue_valid || take_pass),
      .o_ready(skid_ready),
      .i_data (row_queue_valid ? row_queue_data : i_final),
      .o_valid(o_final_valid),
      .i_ready(i_final_ready),
      .o_data (o_final)
  );

  logic unused_inputs;
  assign unused_inputs = ^{i_final.count, i_final.has_data};

`ifndef SYNTHESIS
  // Each W(u) follows its G(u), same job slot and entry, chunk for chunk
  a_row_follows_grad :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take_row |-> open_grad_done_r && i_final.job_slot == open_r.job_slot
                 && i_final.bag == open_r.bag && i_final.chunk <= open_r.last_chunk
                 && (i_final.last_chunk == (i_final.chunk == open_r.last_chunk)));

  a_grad_not_open_twice :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) entry_opens |-> !open_grad_done_r);

  // Entries leave in order and each exactly once
  a_rows_in_tag_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    row_push |-> done_info.tag == free_ptr_r[ENTRY_W-1:0] && free_ptr_r != closed_ptr_r);

  // Rows of one job leave with consecutive entry numbers
  logic [BAG_W-1:0] left_bag_r;
  logic [JOB_SLOT_W-1:0] left_slot_r;
  logic left_any_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      left_any_r <= 1'b0;
    end else if (row_leaves) begin
      left_any_r  <= 1'b1;
      left_bag_r  <= row_queue_data.bag;
      left_slot_r <= row_queue_data.job_slot;
    end
  end

  a_rows_in_entry_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (row_leaves && left_any_r && row_queue_data.job_slot == left_slot_r)
      |-> row_queue_data.bag == left_bag_r + 1'b1 || row_queue_data.bag == '0);

  a_entries_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    PTR_W'(alloc_ptr_r - free_ptr_r) <= PTR_W'(ENTRY_SLOTS));

  a_chain_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    chain_issue |-> !scalar_done_r[chain_tag]);

  // Forward beats never overtake or interleave with training rows
  a_pass_after_rows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take_pass |-> !row_queue_valid && pending_rows_r == '0 && row_reserved_r == '0);

  // The buffer never overflows, and a read returns only a beat that was written
  logic [BUF_DEPTH-1:0] grad_written_r;
  logic [BUF_DEPTH-1:0] row_written_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      grad_written_r <= '0;
      row_written_r  <= '0;
    end else begin
      if (out_frees) begin
        for (int beat = 0; beat < BUF_DEPTH; beat++) begin
          if (BUF_ADDR_W'(beat - int'(entry_r[out_tag].base)) <= BUF_ADDR_W'(entry_r[out_tag].last_chunk)) begin
            grad_written_r[beat] <= 1'b0;
            row_written_r[beat]  <= 1'b0;
          end
        end
      end
      if (write_grad_r) begin
        grad_written_r[write_addr_r] <= 1'b1;
      end
      if (write_row_r) begin
        row_written_r[write_addr_r] <= 1'b1;
      end
    end
  end

  a_buffer_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) buf_used_r <= BUF_COUNT_W'(BUF_DEPTH));

  a_grad_write_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    write_grad_r |-> !grad_written_r[write_addr_r]);

  a_row_write_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    write_row_r |-> !row_written_r[write_addr_r]);

  a_read_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    buf_re |-> grad_written_r[buf_raddr] && row_written_r[buf_raddr]);

  // Queues never refuse a push
  a_row_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) row_push |-> &row_push_ready);

  a_row_halves_together :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) row_queue_valid == upper_valid);

  a_err_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) err_push |-> unused_err_push_ready);

  // nh_red holds a refused beat, and the record output holds a refused record
  a_input_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_final_valid && !o_final_ready) |=> i_final_valid && $stable(
      i_final
  ));

  a_err_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_err_valid && !i_err_ready) |=> o_err_valid && $stable(
      o_err_event
  ));

  a_output_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_final_valid && !i_final_ready) |=> o_final_valid && $stable(
      o_final
  ));
`endif

endmodule
