// Address generation. Each token is bounds-checked against its job's table,
// its row address (base + index x stride) is formed over three stages, and
// the row is split into 64-byte sectors that take consecutive ROB slots and
// leave two a cycle, one per cache bank. Every token, with or without a row,
// leaves one metadata entry for nh_deq in token order, except a skipped index
// that does not close its bag. In an UPDATE a gradient bag's tokens read the
// gradient matrix and a row bag's one token reads the trained row and its
// momentum word, allocating no cache way. Hint rows of a prefetch command take
// their own path in nh_agen_hint and use only bank cycles that demand leaves
// idle.
module nh_agen
  import nh_pkg::*;
  import nh_agen_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Jobs
    input job_ctx_t [NUM_JOB_SLOTS-1:0] i_job_ctx,
    input logic                         i_job_start_valid,
    input logic     [   JOB_SLOT_W-1:0] i_job_start_slot,

    // Tokens
    input  logic   i_token_valid,
    output logic   o_token_ready,
    input  token_t i_token,

    // ROB allocation
    output logic [           1:0] o_rob_alloc_count,
    input  logic [ROB_SLOT_W-1:0] i_rob_alloc_slot,
    input  logic [  ROB_SLOT_W:0] i_rob_free_count,

    // Sector requests, one per cache bank
    output logic        [CACHE_BANKS-1:0] o_req_valid,
    input  logic        [CACHE_BANKS-1:0] i_req_ready,
    output sector_req_t [CACHE_BANKS-1:0] o_req,

    // Row metadata
    output logic      o_meta_valid,
    input  logic      i_meta_ready,
    output row_meta_t o_meta,

    // Job outcome
    output logic [NUM_JOB_SLOTS-1:0][COUNT_W-1:0] o_job_skipped,

    // Prefetch command
    input logic    i_pf_running,
    input pf_ctx_t i_pf_ctx,

    // Hint rows
    input  logic      i_hint_row_valid,
    output logic      o_hint_row_ready,
    input  hint_row_t i_hint_row,
    input  logic      i_hint_flush,

    // Hint sectors, one per cache bank
    output logic      [CACHE_BANKS-1:0] o_hint_valid,
    input  logic      [CACHE_BANKS-1:0] i_hint_ready,
    output hint_req_t [CACHE_BANKS-1:0] o_hint,

    // Hint accounting
    output hint_acct_t o_hint_acct,
    output logic       o_hint_busy,

    // Errors and ECC
    output logic        o_err_valid,
    input  logic        i_err_ready,
    output err_event_t  o_err_event,
    output ecc_count_t  o_ecc_count,
    input  ecc_inject_t i_ecc_inject,
    output logic        o_ecc_inject_done
);

  localparam int BANK_COUNT_W = $clog2(BANK_DEPTH + 1);
  localparam int ERR_DEPTH = 2;

  // Input
  logic                                                      skid_ready;
  logic                                                      in_valid;
  logic                                                      in_ready;
  token_t                                                    in_token;
  job_ctx_t                                                  in_ctx;
  read_table_t                                               in_table;
  logic                                                      in_take;
  logic                                                      in_row;
  logic                                                      in_out_of_range;
  logic                                                      in_skip;
  logic                                                      in_drop;
  token_t                                                    in_kept;

  // Address stages
  logic                                                      s1_valid_r;
  token_t                                                    s1_token_r;
  row_partials_t                                             s1_partials_r;
  logic                                                      s2_valid_r;
  token_t                                                    s2_token_r;
  logic          [          PRODUCT_W-1:0]                   s2_product_r;
  logic                                                      s3_valid_r;
  token_t                                                    s3_token_r;
  logic          [             ADDR_W-1:0]                   s3_addr_r;
  logic                                                      s1_move;
  logic                                                      s2_move;
  logic                                                      s3_move;
  job_ctx_t                                                  s2_ctx;
  job_ctx_t                                                  s3_ctx;
  read_table_t                                               s2_table;
  read_table_t                                               s3_table;
  logic          [      ROW_SECTORS_W-1:0]                   s3_sectors;

  // Issue stage
  logic                                                      iss_valid_r;
  token_t                                                    iss_token_r;
  logic          [      SECTOR_ADDR_W-1:0]                   iss_sector_r;
  logic          [      ROW_SECTORS_W-1:0]                   iss_left_r;
  logic          [      ROW_SECTORS_W-1:0]                   iss_sectors_r;
  logic          [    SECTOR_OFFSET_W-1:0]                   iss_start_r;
  logic          [            QUEUE_W-1:0]                   iss_queue_r;
  logic          [         CACHE_WAYS-1:0]                   iss_ways_r;
  logic                                                      iss_started_r;
  logic                                                      iss_row;
  logic                                                      iss_done;
  logic                                                      issue_a;
  logic                                                      issue_b;
  logic                                                      bank_a;
  logic          [        CACHE_BANKS-1:0]                   bank_ready;
  logic          [        CACHE_BANKS-1:0]                   req_valid;
  logic          [        CACHE_BANKS-1:0]                   bank_push;
  sector_req_t   [        CACHE_BANKS-1:0]                   bank_req;
  logic          [        CACHE_BANKS-1:0][BANK_COUNT_W-1:0] unused_bank_count;
  logic          [        CACHE_BANKS-1:0]                   unused_bank_empty;
  logic          [        CACHE_BANKS-1:0]                   unused_bank_full;

  // Metadata
  logic                                                      meta_push;
  logic                                                      meta_valid;
  logic                                                      meta_ready;
  row_meta_t                                                 meta_in;

  // Errors and counts
  logic                                                      err_push;
  logic                                                      err_ready;
  err_event_t                                                err_in;
  logic          [$clog2(ERR_DEPTH+1)-1:0]                   unused_err_count;
  logic                                                      unused_err_empty;
  logic                                                      unused_err_full;
  logic                                                      oor_err_valid;
  logic                                                      oor_err_take;
  err_event_t                                                oor_err;
  logic                                                      meta_err_valid;
  logic                                                      meta_err_take;
  err_event_t                                                meta_err;
  logic                                                      hint_err_valid;
  logic                                                      hint_err_take;
  err_event_t                                                hint_err;
  logic                                                      demand_err_valid;
  logic                                                      hint_turn_r;
  logic                                                      err_load;
  logic                                                      err_valid_r;
  err_event_t                                                err_r;
  logic          [      NUM_JOB_SLOTS-1:0][     COUNT_W-1:0] skipped_r;

  // Per job slot, the trained table and the gradient matrix. An UPDATE's
  // trained rows are FP32 with the momentum word after the elements, and its
  // gradient rows are FP32 of the same dimension. Tokens of a job come long
  // after its dispatch, so the tables can be registered.
  read_table_t   [      NUM_JOB_SLOTS-1:0]                   trained_table_r;
  read_table_t   [      NUM_JOB_SLOTS-1:0]                   grad_table_r;

  always_ff @(posedge i_clk) begin
    for (int slot = 0; slot < NUM_JOB_SLOTS; slot++) begin
      trained_table_r[slot].base <= i_job_ctx[slot].tdesc.base;
      trained_table_r[slot].stride <= i_job_ctx[slot].tdesc.stride;
      trained_table_r[slot].bytes <= i_job_ctx[slot].update ? row_bytes(
          FMT_FP32, i_job_ctx[slot].tdesc.dim
      ) + ROW_BYTES_W'(FP_W / 8) : row_bytes(
          i_job_ctx[slot].tdesc.fmt, i_job_ctx[slot].tdesc.dim
      );
      grad_table_r[slot].base <= i_job_ctx[slot].grad_addr;
      grad_table_r[slot].stride <= i_job_ctx[slot].grad_stride;
      grad_table_r[slot].bytes <= row_bytes(FMT_FP32, i_job_ctx[slot].tdesc.dim);
    end
  end

  // Tokens in through a skid buffer, so ready leaves from a flop
  nh_skid #(
      .WIDTH($bits(token_t))
  ) u_in (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_token_valid),
      .o_ready(skid_ready),
      .i_data (i_token),
      .o_valid(in_valid),
      .i_ready(in_ready),
      .o_data (in_token)
  );

  // Handshake outputs stay low for the whole reset, its first cycle included
  assign o_token_ready = i_rst_n && skid_ready;

  // Bounds check, as signed 64-bit against the table's last row or the
  // gradient matrix's row count. A row bag is never skipped, because its entry
  // would then write a row of zeros.
  assign in_ctx = i_job_ctx[in_token.job_slot];
  assign in_table = (in_ctx.update && !in_token.row_bag) ? grad_table_r[in_token.job_slot]
      : trained_table_r[in_token.job_slot];
  assign in_row = !in_token.no_row && !in_token.eoj && !in_token.poison;
  assign in_out_of_range = in_row && ((in_ctx.update && !in_token.row_bag)
      ? contribution_out_of_range(
      in_token.index, in_ctx.grad_rows
  ) : index_out_of_range(
      in_token.index, in_ctx.tdesc.last_row
  ));
  assign in_skip = in_out_of_range && in_ctx.oor == OOR_SKIP && !in_token.row_bag;
  assign in_drop = in_skip && !in_token.last;

  // A skipped index leaves nothing, unless it closes its bag
  always_comb begin
    in_kept = in_token;
    if (in_out_of_range) begin
      in_kept.no_row = 1'b1;
      in_kept.weight = '0;
      if (!in_skip) begin
        in_kept.poison = 1'b1;
        in_kept.reason = ERR_INDEX_OOR;
      end
    end
  end

  assign in_ready = (!s1_valid_r || s1_move) && (!in_out_of_range || err_ready);
  assign in_take  = in_valid && in_ready;

  // Two 16 x 16 partial products
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else if (in_take) begin
      s1_valid_r <= !in_drop;
    end else if (s1_move) begin
      s1_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (in_take) begin
      s1_token_r <= in_kept;
      s1_partials_r <= row_partials(in_token.index[ROW_NUM_W-1:0], in_table.stride);
    end
  end

  // Product, then address
  assign s1_move = s1_valid_r && (!s2_valid_r || s2_move);
  assign s2_move = s2_valid_r && (!s3_valid_r || s3_move);
  assign s3_move = s3_valid_r && (!iss_valid_r || iss_done);
  assign s2_ctx = i_job_ctx[s2_token_r.job_slot];
  assign s3_ctx = i_job_ctx[s3_token_r.job_slot];
  assign s2_table = (s2_ctx.update && !s2_token_r.row_bag) ? grad_table_r[s2_token_r.job_slot]
      : trained_table_r[s2_token_r.job_slot];
  assign s3_table = (s3_ctx.update && !s3_token_r.row_bag) ? grad_table_r[s3_token_r.job_slot]
      : trained_table_r[s3_token_r.job_slot];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
      s3_valid_r <= 1'b0;
    end else begin
      if (s1_move) begin
        s2_valid_r <= 1'b1;
      end else if (s2_move) begin
        s2_valid_r <= 1'b0;
      end
      if (s2_move) begin
        s3_valid_r <= 1'b1;
      end else if (s3_move) begin
        s3_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_move) begin
      s2_token_r   <= s1_token_r;
      s2_product_r <= row_product(s1_partials_r);
    end
    if (s2_move) begin
      s3_token_r <= s2_token_r;
      s3_addr_r  <= row_address(s2_table.base, s2_product_r);
    end
  end

  // Sectors from the row's first byte to its last
  assign s3_sectors = row_sector_count(s3_addr_r[SECTOR_OFFSET_W-1:0], s3_table.bytes);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      iss_valid_r <= 1'b0;
      iss_started_r <= 1'b0;
      iss_left_r <= '0;
      iss_sector_r <= '0;
    end else begin
      if (s3_move) begin
        iss_valid_r <= 1'b1;
        iss_started_r <= 1'b0;
        iss_left_r <= s3_sectors;
        iss_sector_r <= s3_addr_r[ADDR_W-1:SECTOR_OFFSET_W];
      end else begin
        if (iss_done) begin
          iss_valid_r <= 1'b0;
        end
        if (issue_a) begin
          iss_started_r <= 1'b1;
          iss_left_r <= iss_left_r - ROW_SECTORS_W'(issue_a) - ROW_SECTORS_W'(issue_b);
          iss_sector_r <= iss_sector_r + SECTOR_ADDR_W'(issue_a) + SECTOR_ADDR_W'(issue_b);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (s3_move) begin
      iss_token_r   <= s3_token_r;
      iss_sectors_r <= s3_sectors;
      iss_start_r   <= s3_addr_r[SECTOR_OFFSET_W-1:0];
      iss_queue_r   <= s3_ctx.queue;
      iss_ways_r    <= s3_token_r.row_bag ? '0 : s3_ctx.cache_ways;
    end
  end

  // Two sectors a cycle at most, consecutive, so on different banks. The
  // row's metadata leaves with its first sector.
  assign iss_row = !iss_token_r.no_row && !iss_token_r.eoj;
  assign bank_a = iss_sector_r[0];
  assign issue_a = i_rst_n && iss_valid_r && iss_row && bank_ready[bank_a] && i_rob_free_count != '0
      && (iss_started_r || meta_ready);
  assign issue_b = issue_a && iss_left_r >= ROW_SECTORS_W'(2) && bank_ready[!bank_a]
      && i_rob_free_count >= (ROB_SLOT_W + 1)'(2);
  assign iss_done = iss_valid_r && (iss_row ? (issue_a && iss_left_r
                                               == ROW_SECTORS_W'(issue_a) + ROW_SECTORS_W'(issue_b))
                                            : meta_ready);

  assign o_rob_alloc_count = 2'(issue_a) + 2'(issue_b);

  always_comb begin
    bank_push = '0;
    bank_req  = '0;
    if (issue_a) begin
      bank_push[bank_a] = 1'b1;
      bank_req[bank_a].sector = iss_sector_r;
      bank_req[bank_a].rob_slot = i_rob_alloc_slot;
      bank_req[bank_a].queue = iss_queue_r;
      bank_req[bank_a].ways = iss_ways_r;
    end
    if (issue_b) begin
      bank_push[!bank_a] = 1'b1;
      bank_req[!bank_a].sector = iss_sector_r + 1'b1;
      bank_req[!bank_a].rob_slot = i_rob_alloc_slot + 1'b1;
      bank_req[!bank_a].queue = iss_queue_r;
      bank_req[!bank_a].ways = iss_ways_r;
    end
  end

  for (genvar bank = 0; bank < CACHE_BANKS; bank++) begin : g_bank
    nh_fifo #(
        .WIDTH($bits(sector_req_t)),
        .DEPTH(BANK_DEPTH)
    ) u_queue (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_push_valid(bank_push[bank]),
        .o_push_ready(bank_ready[bank]),
        .i_push_data (bank_req[bank]),
        .o_pop_valid (req_valid[bank]),
        .i_pop_ready (i_req_ready[bank] && i_rst_n),
        .o_pop_data  (o_req[bank]),
        .o_count     (unused_bank_count[bank]),
        .o_empty     (unused_bank_empty[bank]),
        .o_full      (unused_bank_full[bank])
    );
  end

  assign o_req_valid = i_rst_n ? req_valid : '0;

  // Metadata in token order
  assign meta_push   = iss_valid_r && (iss_row ? (issue_a && !iss_started_r) : 1'b1) && meta_ready;

  always_comb begin
    meta_in = '0;
    meta_in.job_slot = iss_token_r.job_slot;
    meta_in.win_slot = iss_token_r.win_slot;
    meta_in.bag = iss_token_r.bag;
    meta_in.index = iss_token_r.index;
    meta_in.first = iss_token_r.first;
    meta_in.last = iss_token_r.last;
    meta_in.no_row = !iss_row;
    meta_in.poison = iss_token_r.poison;
    meta_in.reason = iss_token_r.reason;
    meta_in.eoj = iss_token_r.eoj;
    meta_in.row_bag = iss_token_r.row_bag;
    if (iss_row) begin
      meta_in.weight = iss_token_r.weight;
      meta_in.rob_slot = i_rob_alloc_slot;
      meta_in.sectors = iss_sectors_r;
      meta_in.start = iss_start_r;
    end
  end

  nh_agen_meta u_meta (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_job_ctx        (i_job_ctx),
      .i_push_valid     (meta_push),
      .o_push_ready     (meta_ready),
      .i_push           (meta_in),
      .o_pop_valid      (meta_valid),
      .i_pop_ready      (i_meta_ready && i_rst_n),
      .o_pop            (o_meta),
      .o_err_valid      (meta_err_valid),
      .i_err_ready      (meta_err_take),
      .o_err_event      (meta_err),
      .o_ecc_count      (o_ecc_count),
      .i_ecc_inject     (i_ecc_inject),
      .o_ecc_inject_done(o_ecc_inject_done)
  );

  assign o_meta_valid = i_rst_n && meta_valid;

  // Out-of-range records and the skipped count
  assign err_push = in_take && in_out_of_range;

  always_comb begin
    err_in = '0;
    err_in.reason = in_skip ? ERR_INDEX_SKIPPED : ERR_INDEX_OOR;
    err_in.queue = in_ctx.queue;
    err_in.job_tag = in_ctx.tag;
    err_in.bag = in_token.bag;
    err_in.table_id = in_ctx.table_id;
    err_in.index = in_token.index;
    err_in.row_bag = in_token.row_bag;
  end

  nh_fifo #(
      .WIDTH($bits(err_event_t)),
      .DEPTH(ERR_DEPTH)
  ) u_err (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(err_push),
      .o_push_ready(err_ready),
      .i_push_data (err_in),
      .o_pop_valid (oor_err_valid),
      .i_pop_ready (oor_err_take),
      .o_pop_data  (oor_err),
      .o_count     (unused_err_count),
      .o_empty     (unused_err_empty),
      .o_full      (unused_err_full)
  );

  // Hint rows
  nh_agen_hint u_hint (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_pf_running  (i_pf_running),
      .i_pf_ctx      (i_pf_ctx),
      .i_flush       (i_hint_flush),
      .i_row_valid   (i_hint_row_valid),
      .o_row_ready   (o_hint_row_ready),
      .i_row         (i_hint_row),
      .i_demand_valid(req_valid),
      .o_hint_valid  (o_hint_valid),
      .i_hint_ready  (i_hint_ready),
      .o_hint        (o_hint),
      .o_acct        (o_hint_acct),
      .o_busy        (o_hint_busy),
      .o_err_valid   (hint_err_valid),
      .i_err_ready   (hint_err_take),
      .o_err_event   (hint_err)
  );

  // One record register for all sources. Demand records keep their order,
  // metadata errors first, and take turns with hint records.
  assign demand_err_valid = meta_err_valid || oor_err_valid;
  assign err_load = !err_valid_r || i_err_ready;
  assign hint_err_take = err_load && hint_err_valid && (hint_turn_r || !demand_err_valid);
  assign meta_err_take = err_load && meta_err_valid && !hint_err_take;
  assign oor_err_take = err_load && oor_err_valid && !meta_err_valid && !hint_err_take;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_valid_r <= 1'b0;
      err_r <= '0;
    end else if (err_load) begin
      err_valid_r <= demand_err_valid || hint_err_valid;
      if (hint_err_take) begin
        err_r <= hint_err;
      end else begin
        err_r <= meta_err_valid ? meta_err : oor_err;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hint_turn_r <= 1'b0;
    end else if (hint_err_take) begin
      hint_turn_r <= 1'b0;
    end else if (meta_err_take || oor_err_take) begin
      hint_turn_r <= 1'b1;
    end
  end

  assign o_err_valid = i_rst_n && err_valid_r;
  assign o_err_event = err_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      skipped_r <= '0;
    end else begin
      for (int job = 0; job < NUM_JOB_SLOTS; job++) begin
        if (i_job_start_valid && i_job_start_slot == JOB_SLOT_W'(job)) begin
          skipped_r[job] <= '0;
        end else if (in_take && in_skip && in_token.job_slot == JOB_SLOT_W'(job)) begin
          skipped_r[job] <= skipped_r[job] + 1'b1;
        end
      end
    end
  end

  assign o_job_skipped = skipped_r;

  logic unused_bits;
  assign unused_bits = ^{in_ctx, s2_ctx, s3_ctx, in_table.base, in_table.bytes, s2_table.stride,
      s2_table.bytes, s3_table.base, s3_table.stride};

`ifndef SYNTHESIS
  a_token_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_token_valid && !o_token_ready |=> i_token_valid && $stable(
      i_token
  ))
  else $error("nh_agen: token changed before it was taken");

  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_req_valid[0] && !i_req_ready[0] |=> o_req_valid[0] && $stable(
      o_req[0]
  ))
  else $error("nh_agen: bank 0 request changed before it was taken");

  a_req_stable_1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_req_valid[1] && !i_req_ready[1] |=> o_req_valid[1] && $stable(
      o_req[1]
  ))
  else $error("nh_agen: bank 1 request changed before it was taken");

  a_req_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!o_req_valid[0] || !o_req[0].sector[0]) && (!o_req_valid[1] || o_req[1].sector[0]))
  else $error("nh_agen: sector request on the wrong bank");

  a_meta_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_meta_valid && !i_meta_ready |=> o_meta_valid && $stable(
      o_meta
  ))
  else $error("nh_agen: metadata changed before it was taken");

  a_err_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_err_valid && !i_err_ready |=> o_err_valid && $stable(
      o_err_event
  ))
  else $error("nh_agen: error event changed before it was taken");

  a_hint_after_demand :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_hint_valid & o_req_valid) == '0)
  else $error("nh_agen: hint sector offered next to a demand request");

  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (ROB_SLOT_W + 1)'(o_rob_alloc_count) <= i_rob_free_count)
  else $error("nh_agen: more ROB slots taken than free");

  a_alloc_advances :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rob_alloc_count != '0 |=> i_rob_alloc_slot == $past(
      i_rob_alloc_slot + ROB_SLOT_W'(o_rob_alloc_count)
  ))
  else $error("nh_agen: ROB allocation pointer did not follow the allocation");

  a_row_sectors :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      iss_valid_r && iss_row |-> iss_sectors_r != '0 && int'(iss_sectors_r) <= 33)
  else $error("nh_agen: row of no sectors or more than 33");

  for (genvar bank = 0; bank < CACHE_BANKS; bank++) begin : g_req_check
    a_req_partition :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        bank_push[bank] |-> bank_req[bank].queue == i_job_ctx[iss_token_r.job_slot].queue
        && bank_req[bank].ways == (iss_token_r.row_bag ? '0
        : i_job_ctx[iss_token_r.job_slot].cache_ways))
    else $error("nh_agen: bank %0d request without its job's queue and ways", bank);
  end

  // The tables are registered, so a slot's context must hold a cycle before its tokens
  read_table_t settle_table;

  always_comb begin
    settle_table.base   = in_ctx.tdesc.base;
    settle_table.stride = in_ctx.tdesc.stride;
    settle_table.bytes  = row_bytes(in_ctx.tdesc.fmt, in_ctx.tdesc.dim);
    if (in_ctx.update && !in_token.row_bag) begin
      settle_table.base   = in_ctx.grad_addr;
      settle_table.stride = in_ctx.grad_stride;
      settle_table.bytes  = row_bytes(FMT_FP32, in_ctx.tdesc.dim);
    end else if (in_ctx.update) begin
      settle_table.bytes = row_bytes(FMT_FP32, in_ctx.tdesc.dim) + ROW_BYTES_W'(4);
    end
  end

  a_tables_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      in_take && in_row |-> in_table == settle_table)
  else $error("nh_agen: token of job slot %0d in the cycle its context changed", in_token.job_slot);

  // A row bag is one token of an UPDATE, and its row passed the first pass
  a_row_bag_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_token_valid && i_token.row_bag && !i_token.eoj |-> i_token.first && i_token.last
      && i_job_ctx[i_token.job_slot].update)
  else $error("nh_agen: row bag token outside an UPDATE or not alone in its bag");

  a_quiet_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_token_ready && o_rob_alloc_count == '0
      && o_req_valid == '0 && !o_meta_valid && !o_err_valid && !o_hint_row_ready
      && o_hint_valid == '0)
  else $error("nh_agen: ready or allocation during reset");
`endif

endmodule
