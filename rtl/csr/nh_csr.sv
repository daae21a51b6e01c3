// Offsets, indices and weights of each job, turned into row tokens. A job's
// offsets are read twice: the first pass (nh_csr_check) validates all of them
// while earlier jobs still issue, and the second (nh_csr_open) opens the bags
// into the window (nh_csr_window), which prefetches indices and weights per
// slot and interleaves the tokens. A delta job also reads its bag bases in
// the second pass, on a fourth stream (nh_csr_bases) that hands each bag its
// base on the way to the window. Short bags then reserve their beats in a
// stream of their own (nh_csr_short), which reads ahead of the window. Here we
// keep each job's outcome and land every returned beat in its SECDED buffer,
// and nh_csr_reads shares the control reads among the six readers by tag. An
// UPDATE reads its row list twice as well: whole beside the offsets in the
// first pass (nh_csr_rows), and as the bases of its gradient bags in the
// second, where the window opens each entry's row bag behind its gradient
// bag. Its outcome counts entries in place of bags.
module nh_csr
  import nh_pkg::*;
  import nh_csr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Jobs
    input  job_ctx_t  [NUM_JOB_SLOTS-1:0] i_job_ctx,
    input  logic                          i_dispatch_valid,
    output logic                          o_dispatch_ready,
    input  dispatch_t                     i_dispatch,
    input  logic                          i_abort_valid,
    input  logic      [   JOB_SLOT_W-1:0] i_abort_slot,

    // Control reads
    output logic         o_ctrl_rd_req_valid,
    input  logic         i_ctrl_rd_req_ready,
    output ctrl_rd_req_t o_ctrl_rd_req,
    input  logic         i_ctrl_rd_rsp_valid,
    input  ctrl_rd_rsp_t i_ctrl_rd_rsp,

    // Tokens
    output logic   o_token_valid,
    input  logic   i_token_ready,
    output token_t o_token,

    // Job outcome
    output job_end_t [NUM_JOB_SLOTS-1:0] o_job_end,

    // Errors and ECC
    output logic        o_err_valid,
    input  logic        i_err_ready,
    output err_event_t  o_err_event,
    output ecc_count_t  o_ecc_count,
    input  ecc_inject_t i_ecc_inject,
    output logic        o_ecc_inject_done
);

  localparam int READERS = 6;
  localparam int READER_CHECK = 0;
  localparam int READER_OPEN = 1;
  localparam int READER_WINDOW = 2;
  localparam int READER_BASES = 3;
  localparam int READER_SHORT = 4;
  localparam int READER_ROWS = 5;
  localparam int END_SOURCES = 6;

  // Per job
  logic        [          NUM_JOB_SLOTS-1:0]                    active_r;
  logic        [          NUM_JOB_SLOTS-1:0]                    ending_r;
  err_reason_e [          NUM_JOB_SLOTS-1:0]                    end_reason_r;
  logic        [          NUM_JOB_SLOTS-1:0][        POS_W-1:0] end_pos_r;
  logic        [          NUM_JOB_SLOTS-1:0]                    record_r;
  logic        [          NUM_JOB_SLOTS-1:0][OUTSTANDING_W-1:0] outstanding_r;
  logic        [          NUM_JOB_SLOTS-1:0][          BAG_W:0] closed_r;
  job_end_t    [          NUM_JOB_SLOTS-1:0]                    job_end_r;
  logic        [          NUM_JOB_SLOTS-1:0]                    job_quiet;
  end_req_t    [            END_SOURCES-1:0]                    end_req;
  logic        [          NUM_JOB_SLOTS-1:0]                    end_set;
  logic        [                    BAG_W:0]                    abort_closed;
  logic                                                         abort_live;
  end_req_t    [          NUM_JOB_SLOTS-1:0]                    end_sel;

  // Dispatch and the checked-job queue
  logic                                                         dispatch_take;
  job_ctx_t                                                     dispatch_ctx;
  logic                                                         dispatch_trivial;
  logic                                                         check_idle;
  logic                                                         checked_push;
  logic                                                         checked_push_ready;
  logic        [             JOB_SLOT_W-1:0]                    checked_push_job;
  logic                                                         checked_valid;
  logic        [             JOB_SLOT_W-1:0]                    checked_job;
  logic                                                         checked_pop;
  logic        [$clog2(NUM_JOB_SLOTS+1)-1:0]                    unused_checked_count;
  logic                                                         unused_checked_empty;
  logic                                                         unused_checked_full;
  logic                                                         check_done_valid;
  logic        [             JOB_SLOT_W-1:0]                    check_done_job;
  logic                                                         check_start;

  // Row list, first pass
  logic                                                         rows_start;
  logic                                                         rows_busy;
  logic                                                         rows_req_valid;
  read_req_t                                                    rows_req;
  logic                                                         rows_rd_valid;
  logic        [            OFF_ENTRY_W-1:0]                    rows_rd_entry;
  logic        [              OFF_POS_W-1:0]                    rows_passed;
  logic                                                         rows_all;
  logic                                                         rows_fail;
  err_reason_e                                                  rows_fail_reason;
  logic        [              OFF_POS_W-1:0]                    rows_fail_pos;

  // Offset streams
  logic                                                         check_stream_busy;
  logic                                                         check_req_valid;
  read_req_t                                                    check_req;
  logic                                                         check_rd_valid;
  logic        [            OFF_ENTRY_W-1:0]                    check_rd_entry;
  logic                                                         check_beat_valid;
  logic                                                         check_beat_ready;
  off_beat_t                                                    check_beat;
  logic                                                         open_stream_start;
  logic        [             JOB_SLOT_W-1:0]                    open_stream_job;
  job_ctx_t                                                     open_ctx;
  logic                                                         open_stream_busy;
  logic                                                         open_req_valid;
  read_req_t                                                    open_req;
  logic                                                         open_rd_valid;
  logic        [            OFF_ENTRY_W-1:0]                    open_rd_entry;
  logic                                                         open_beat_valid;
  logic                                                         open_beat_ready;
  off_beat_t                                                    open_beat;
  logic                                                         open_job_ready;
  logic                                                         item_valid;
  logic                                                         item_ready;
  open_item_t                                                   item;

  // Bases
  logic                                                         bases_start;
  logic                                                         bases_busy;
  logic                                                         bases_req_valid;
  read_req_t                                                    bases_req;
  logic                                                         land_base;
  logic                                                         based_valid;
  logic                                                         based_ready;
  open_item_t                                                   based;
  logic                                                         bases_single;
  logic                                                         bases_double;

  // Short bags
  logic                                                         short_req_valid;
  read_req_t                                                    short_req;
  logic                                                         short_item_valid;
  logic                                                         short_item_ready;
  open_item_t                                                   short_item;
  logic        [                        1:0][  SHORT_BEATS-1:0] short_landed;
  logic        [                        1:0][  SHORT_BEATS-1:0] short_fail;
  logic        [                        1:0][  SHORT_BEATS-1:0] short_timeout;
  logic        [                        1:0][  SHORT_BEATS-1:0] short_used;
  logic        [                        1:0]                    short_use_valid;
  logic        [                        1:0][SHORT_ENTRY_W-1:0] short_use_entry;
  freed_t                                                       short_freed;

  // Window
  logic                                                         token_valid;
  logic                                                         window_req_valid;
  read_req_t                                                    window_req;
  logic                                                         bag_closed;
  logic        [             JOB_SLOT_W-1:0]                    bag_closed_job;
  logic                                                         eoj;
  logic        [             JOB_SLOT_W-1:0]                    eoj_job;
  logic        [                        1:0]                    window_single;
  logic        [                        1:0]                    window_double;

  // Requests and tags
  logic        [                READERS-1:0]                    reader_want;
  read_req_t   [                READERS-1:0]                    reader_req;
  logic        [                READERS-1:0]                    reader_grant;
  logic                                                         commit;
  read_req_t                                                    chosen;

  // Responses
  logic                                                         land_valid_r;
  land_t                                                        land_r;
  logic                                                         land_off;
  logic                                                         land_window;

  // Offset buffer reads
  logic                                                         off_read_open;
  logic                                                         off_read_check;
  logic                                                         off_read_rows;
  logic                                                         off_decode_r;
  logic        [                 WORD_W-1:0]                    off_word;
  logic                                                         off_single;
  logic                                                         off_double;

  // Errors
  logic        [          NUM_JOB_SLOTS-1:0]                    unused_record_pick;
  logic        [             JOB_SLOT_W-1:0]                    record_job;
  logic                                                         record_any;
  logic                                                         err_valid_r;
  logic        [             JOB_SLOT_W-1:0]                    err_job_r;
  err_event_t                                                   err_event_r;
  logic                                                         err_load;
  ecc_count_t                                                   ecc_count_r;
  logic        [              ECC_SUM_W-1:0]                    single_sum;
  logic        [              ECC_SUM_W-1:0]                    double_sum;
  logic        [                        1:0]                    single_carry_r;
  logic        [                        1:0]                    double_carry_r;

  // A rejected job and a job without bags skip the offsets check
  assign dispatch_ctx = i_job_ctx[i_dispatch.slot];
  assign dispatch_trivial = i_dispatch.reject || dispatch_ctx.num_bags == '0;
  assign o_dispatch_ready = i_rst_n && check_idle && !check_stream_busy && !rows_busy
      && checked_push_ready;
  assign dispatch_take = i_dispatch_valid && o_dispatch_ready;
  assign check_start = dispatch_take && !dispatch_trivial;

  assign checked_push = (dispatch_take && dispatch_trivial) || check_done_valid;
  assign checked_push_job = check_done_valid ? check_done_job : i_dispatch.slot;

  nh_fifo #(
      .WIDTH(JOB_SLOT_W),
      .DEPTH(NUM_JOB_SLOTS)
  ) u_checked (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(checked_push),
      .o_push_ready(checked_push_ready),
      .i_push_data (checked_push_job),
      .o_pop_valid (checked_valid),
      .i_pop_ready (checked_pop),
      .o_pop_data  (checked_job),
      .o_count     (unused_checked_count),
      .o_empty     (unused_checked_empty),
      .o_full      (unused_checked_full)
  );

  // First pass
  nh_csr_stream #(
      .KIND(KIND_CHECK)
  ) u_check_stream (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (check_start),
      .i_job       (i_dispatch.slot),
      .i_addr      (dispatch_ctx.offsets_addr),
      .i_count     (OFF_COUNT_W'(dispatch_ctx.num_bags) + 1'b1),
      .i_idx64     (dispatch_ctx.idx64),
      .i_ending    (ending_r),
      .o_busy      (check_stream_busy),
      .o_req_valid (check_req_valid),
      .i_req_take  (commit && reader_grant[READER_CHECK]),
      .o_req       (check_req),
      .i_land_valid(land_off && land_r.kind == KIND_CHECK),
      .i_land_entry(land_r.entry),
      .i_land_last (land_r.last),
      .o_rd_valid  (check_rd_valid),
      .o_rd_entry  (check_rd_entry),
      .i_rd_grant  (off_read_check),
      .i_rd_data   (off_word),
      .i_rd_single (off_single),
      .i_rd_double (off_double),
      .o_beat_valid(check_beat_valid),
      .i_beat_ready(check_beat_ready),
      .o_beat      (check_beat)
  );

  assign rows_start = check_start && dispatch_ctx.update;

  nh_csr_rows u_rows (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_start      (rows_start),
      .i_job        (i_dispatch.slot),
      .i_addr       (dispatch_ctx.bases_addr),
      .i_count      (dispatch_ctx.num_bags),
      .i_idx64      (dispatch_ctx.idx64),
      .i_last_row   (dispatch_ctx.tdesc.last_row),
      .i_ending     (ending_r),
      .i_done       (check_done_valid && checked_push_ready),
      .o_busy       (rows_busy),
      .o_req_valid  (rows_req_valid),
      .i_req_take   (commit && reader_grant[READER_ROWS]),
      .o_req        (rows_req),
      .i_land_valid (land_off && land_r.kind == KIND_ROWS),
      .i_land_entry (land_r.entry),
      .i_land_last  (land_r.last),
      .o_rd_valid   (rows_rd_valid),
      .o_rd_entry   (rows_rd_entry),
      .i_rd_grant   (off_read_rows),
      .i_rd_data    (off_word),
      .i_rd_single  (off_single),
      .i_rd_double  (off_double),
      .o_passed     (rows_passed),
      .o_all        (rows_all),
      .o_fail       (rows_fail),
      .o_fail_reason(rows_fail_reason),
      .o_fail_pos   (rows_fail_pos)
  );

  nh_csr_check u_check (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_start           (check_start),
      .i_job             (i_dispatch.slot),
      .i_idx64           (dispatch_ctx.idx64),
      .i_update          (dispatch_ctx.update),
      .i_ending          (ending_r),
      .o_idle            (check_idle),
      .i_stream_busy     (check_stream_busy || rows_busy),
      .i_beat_valid      (check_beat_valid),
      .o_beat_ready      (check_beat_ready),
      .i_beat            (check_beat),
      .i_rows_all        (rows_all),
      .i_rows_passed     (rows_passed),
      .i_rows_fail       (rows_fail),
      .i_rows_fail_reason(rows_fail_reason),
      .i_rows_fail_pos   (rows_fail_pos),
      .o_end             (end_req[2]),
      .o_done_valid      (check_done_valid),
      .i_done_ready      (checked_push_ready),
      .o_done_job        (check_done_job)
  );

  // Second pass
  assign open_ctx = i_job_ctx[open_stream_job];

  nh_csr_stream #(
      .KIND(KIND_OPEN)
  ) u_open_stream (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (open_stream_start),
      .i_job       (open_stream_job),
      .i_addr      (open_ctx.offsets_addr),
      .i_count     (OFF_COUNT_W'(open_ctx.num_bags) + 1'b1),
      .i_idx64     (open_ctx.idx64),
      .i_ending    (ending_r),
      .o_busy      (open_stream_busy),
      .o_req_valid (open_req_valid),
      .i_req_take  (commit && reader_grant[READER_OPEN]),
      .o_req       (open_req),
      .i_land_valid(land_off && land_r.kind == KIND_OPEN),
      .i_land_entry(land_r.entry),
      .i_land_last (land_r.last),
      .o_rd_valid  (open_rd_valid),
      .o_rd_entry  (open_rd_entry),
      .i_rd_grant  (off_read_open),
      .i_rd_data   (off_word),
      .i_rd_single (off_single),
      .i_rd_double (off_double),
      .o_beat_valid(open_beat_valid),
      .i_beat_ready(open_beat_ready),
      .o_beat      (open_beat)
  );

  assign checked_pop = checked_valid && open_job_ready;

  nh_csr_open u_open (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_job_ctx     (i_job_ctx),
      .i_ending      (ending_r),
      .i_job_valid   (checked_valid),
      .o_job_ready   (open_job_ready),
      .i_job         (checked_job),
      .o_stream_start(open_stream_start),
      .o_stream_job  (open_stream_job),
      .i_stream_busy (open_stream_busy || bases_busy),
      .i_beat_valid  (open_beat_valid),
      .o_beat_ready  (open_beat_ready),
      .i_beat        (open_beat),
      .o_end         (end_req[3]),
      .o_item_valid  (item_valid),
      .i_item_ready  (item_ready),
      .o_item        (item)
  );

  // Bases of a delta job, or an UPDATE's rows, read beside its offsets
  assign bases_start = open_stream_start && (open_ctx.delta || open_ctx.update);

  nh_csr_bases u_bases (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (bases_start),
      .i_job       (open_stream_job),
      .i_addr      (open_ctx.bases_addr),
      .i_count     (open_ctx.num_bags),
      .i_idx64     (open_ctx.update && open_ctx.idx64),
      .i_ending    (ending_r),
      .o_busy      (bases_busy),
      .o_req_valid (bases_req_valid),
      .i_req_take  (commit && reader_grant[READER_BASES]),
      .o_req       (bases_req),
      .i_land_valid(land_base),
      .i_land_entry(land_r.entry),
      .i_land_last (land_r.last),
      .i_land_code (land_r.code),
      .i_item_valid(item_valid),
      .o_item_ready(item_ready),
      .i_item      (item),
      .o_item_valid(based_valid),
      .i_item_ready(based_ready),
      .o_item      (based),
      .o_end       (end_req[5]),
      .o_ecc_single(bases_single),
      .o_ecc_double(bases_double)
  );

  // Short bags reserve their beats, then wait for the window
  nh_csr_short u_short (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_ending    (ending_r),
      .i_item_valid(based_valid),
      .o_item_ready(based_ready),
      .i_item      (based),
      .o_item_valid(short_item_valid),
      .i_item_ready(short_item_ready),
      .o_item      (short_item),
      .o_req_valid (short_req_valid),
      .i_req_take  (commit && reader_grant[READER_SHORT]),
      .o_req       (short_req),
      .i_land_valid(land_window),
      .i_land      (land_r),
      .o_landed    (short_landed),
      .o_fail      (short_fail),
      .o_timeout   (short_timeout),
      .o_used      (short_used),
      .i_use_valid (short_use_valid),
      .i_use_entry (short_use_entry),
      .i_freed     (short_freed)
  );

  // Window and tokens
  nh_csr_window u_window (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_ending         (ending_r),
      .i_end_reason     (end_reason_r),
      .i_job_quiet      (job_quiet),
      .i_item_valid     (short_item_valid),
      .o_item_ready     (short_item_ready),
      .i_item           (short_item),
      .i_short_landed   (short_landed),
      .i_short_fail     (short_fail),
      .i_short_timeout  (short_timeout),
      .i_short_used     (short_used),
      .o_short_use_valid(short_use_valid),
      .o_short_use_entry(short_use_entry),
      .o_freed          (short_freed),
      .o_req_valid      (window_req_valid),
      .i_req_take       (commit && reader_grant[READER_WINDOW]),
      .o_req            (window_req),
      .i_land_valid     (land_window),
      .i_land           (land_r),
      .o_token_valid    (token_valid),
      .i_token_ready    (i_token_ready && i_rst_n),
      .o_token          (o_token),
      .o_bag_closed     (bag_closed),
      .o_bag_closed_job (bag_closed_job),
      .o_eoj            (eoj),
      .o_eoj_job        (eoj_job),
      .o_end            (end_req[4]),
      .o_ecc_single     (window_single),
      .o_ecc_double     (window_double)
  );

  // One control read a cycle from the six readers, each on a free tag
  assign reader_want = {
    rows_req_valid,
    short_req_valid,
    bases_req_valid,
    window_req_valid,
    open_req_valid,
    check_req_valid
  };
  assign reader_req = {rows_req, short_req, bases_req, window_req, open_req, check_req};

  nh_csr_reads #(
      .READERS(READERS)
  ) u_reads (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_want             (reader_want),
      .i_req              (reader_req),
      .o_grant            (reader_grant),
      .o_commit           (commit),
      .o_chosen           (chosen),
      .o_ctrl_rd_req_valid(o_ctrl_rd_req_valid),
      .i_ctrl_rd_req_ready(i_ctrl_rd_req_ready),
      .o_ctrl_rd_req      (o_ctrl_rd_req),
      .i_ctrl_rd_rsp_valid(i_ctrl_rd_rsp_valid),
      .i_ctrl_rd_rsp      (i_ctrl_rd_rsp),
      .i_ecc_inject       (i_ecc_inject),
      .o_ecc_inject_done  (o_ecc_inject_done),
      .o_land_valid       (land_valid_r),
      .o_land             (land_r),
      .o_end              (end_req[1]),
      .i_active           (active_r),
      .i_eoj              (eoj),
      .i_eoj_job          (eoj_job)
  );

  // Handshake outputs stay low for the whole reset, its first cycle included
  assign o_token_valid = i_rst_n && token_valid;

  // Buffer enables are gated with the reset, so that they are known from the
  // first clock edge, before the reset has cleared the registers they come from
  assign land_off = i_rst_n && land_valid_r
      && (land_r.kind == KIND_CHECK || land_r.kind == KIND_OPEN || land_r.kind == KIND_ROWS);
  assign land_window = i_rst_n && land_valid_r
      && (land_r.kind == KIND_INDEX || land_r.kind == KIND_WEIGHT
          || land_r.kind == KIND_SHORT_INDEX || land_r.kind == KIND_SHORT_WEIGHT);
  assign land_base = i_rst_n && land_valid_r && land_r.kind == KIND_BASE;

  // Offset buffer, shared by both passes and the first pass's rows
  nh_csr_offbuf u_off_buf (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_check_valid(check_rd_valid),
      .i_check_entry(check_rd_entry),
      .i_open_valid (open_rd_valid),
      .i_open_entry (open_rd_entry),
      .i_rows_valid (rows_rd_valid),
      .i_rows_entry (rows_rd_entry),
      .o_check_grant(off_read_check),
      .o_open_grant (off_read_open),
      .o_rows_grant (off_read_rows),
      .i_land_valid (land_off),
      .i_land_kind  (land_r.kind),
      .i_land_entry (land_r.entry),
      .i_land_code  (land_r.code),
      .o_decode     (off_decode_r),
      .o_word       (off_word),
      .o_single     (off_single),
      .o_double     (off_double)
  );

  // An abort counts only while the job has bags left to close (an UPDATE
  // counts entries, closed by their row bags). A job whose last bag has closed
  // keeps its own status, even before its end-of-job token has left.
  assign abort_closed = closed_r[i_abort_slot]
      + (BAG_W + 1)'(bag_closed && bag_closed_job == i_abort_slot);
  assign abort_live = abort_closed < (BAG_W + 1)'(i_job_ctx[i_abort_slot].num_bags);

  // Early ends. The first request for a job wins, and later ones are dropped.
  always_comb begin
    end_req[0] = '0;
    end_req[0].valid = i_abort_valid && abort_live;
    end_req[0].job = i_abort_slot;
    end_req[0].reason = ERR_ABORTED;
  end

  always_comb begin
    for (int job = 0; job < NUM_JOB_SLOTS; job++) begin
      end_set[job] = 1'b0;
      end_sel[job] = '0;
      for (int source = END_SOURCES - 1; source >= 0; source--) begin
        if (end_req[source].valid && end_req[source].job == JOB_SLOT_W'(job)) begin
          end_set[job] = active_r[job] && !ending_r[job];
          end_sel[job] = end_req[source];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= '0;
      ending_r <= '0;
      end_reason_r <= {NUM_JOB_SLOTS{ERR_NONE}};
      end_pos_r <= '0;
      record_r <= '0;
      outstanding_r <= '0;
      closed_r <= '0;
      job_end_r <= '0;
    end else begin
      for (int job = 0; job < NUM_JOB_SLOTS; job++) begin
        if (end_set[job]) begin
          ending_r[job] <= 1'b1;
          end_reason_r[job] <= end_sel[job].reason;
          end_pos_r[job] <= end_sel[job].pos;
          record_r[job] <= 1'b1;
        end

        outstanding_r[job] <= outstanding_r[job]
            + OUTSTANDING_W'(commit && chosen.job == JOB_SLOT_W'(job))
            - OUTSTANDING_W'(land_valid_r && land_r.last && land_r.job == JOB_SLOT_W'(job));

        if (bag_closed && bag_closed_job == JOB_SLOT_W'(job)) begin
          closed_r[job] <= closed_r[job] + 1'b1;
        end

        if (err_load && record_job == JOB_SLOT_W'(job)) begin
          record_r[job] <= 1'b0;
        end

        // The job's outcome holds from its end-of-job token to its next dispatch
        if (eoj && eoj_job == JOB_SLOT_W'(job)) begin
          active_r[job] <= 1'b0;
          job_end_r[job].bags <= closed_r[job];
          job_end_r[job].position <= INDEX_W'(end_pos_r[job]);
          if (ending_r[job]) begin
            job_end_r[job].status <= (end_reason_r[job] == ERR_ABORTED) ? STATUS_ABORTED
                                                                        : STATUS_REJECTED;
            job_end_r[job].reason <= end_reason_r[job];
          end else begin
            job_end_r[job].status <= STATUS_OK;
            job_end_r[job].reason <= ERR_NONE;
          end
        end

        // A job rejected at dispatch has its record written by the queue manager
        if (dispatch_take && i_dispatch.slot == JOB_SLOT_W'(job)) begin
          active_r[job] <= 1'b1;
          ending_r[job] <= i_dispatch.reject;
          end_reason_r[job] <= i_dispatch.reject ? i_dispatch.reason : ERR_NONE;
          end_pos_r[job] <= '0;
          record_r[job] <= 1'b0;
          closed_r[job] <= '0;
        end
      end
    end
  end

  assign o_job_end = job_end_r;

  // Job fields read elsewhere
  logic unused_bits;
  assign unused_bits = ^{dispatch_ctx, open_ctx, chosen};

  // Error records, one per job that ends early
  nh_find_first #(
      .N(NUM_JOB_SLOTS)
  ) u_record_find (
      .i_vec   (record_r),
      .o_found (record_any),
      .o_idx   (record_job),
      .o_onehot(unused_record_pick)
  );

  assign err_load = record_any && (!err_valid_r || i_err_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_valid_r <= 1'b0;
      err_job_r   <= '0;
      err_event_r <= '0;
    end else begin
      if (err_load) begin
        err_valid_r <= 1'b1;
        err_job_r <= record_job;
        err_event_r.reason <= end_reason_r[record_job];
        err_event_r.queue <= i_job_ctx[record_job].queue;
        err_event_r.job_tag <= i_job_ctx[record_job].tag;
        err_event_r.bag <= '0;
        err_event_r.table_id <= i_job_ctx[record_job].table_id;
        err_event_r.index <= INDEX_W'(end_pos_r[record_job]);
        err_event_r.row_bag <= 1'b0;
      end else if (i_err_ready) begin
        err_valid_r <= 1'b0;
      end
    end
  end

  assign o_err_valid = i_rst_n && err_valid_r;
  assign o_err_event = err_event_r;

  always_comb begin
    for (int job = 0; job < NUM_JOB_SLOTS; job++) begin
      job_quiet[job] = outstanding_r[job] == '0 && !record_r[job]
          && !(err_valid_r && err_job_r == JOB_SLOT_W'(job));
    end
  end

  // ECC counts. Four words can be counted in one cycle but the count takes
  // three, so the rest is carried into the next cycle.
  assign single_sum = ECC_SUM_W'(window_single) + ECC_SUM_W'(off_decode_r && off_single)
      + ECC_SUM_W'(bases_single) + ECC_SUM_W'(single_carry_r);
  assign double_sum = ECC_SUM_W'(window_double) + ECC_SUM_W'(off_decode_r && off_double)
      + ECC_SUM_W'(bases_double) + ECC_SUM_W'(double_carry_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ecc_count_r <= '0;
      single_carry_r <= '0;
      double_carry_r <= '0;
    end else begin
      {ecc_count_r.single, single_carry_r} <= ecc_split(single_sum);
      {ecc_count_r.double, double_carry_r} <= ecc_split(double_sum);
    end
  end

  assign o_ecc_count = ecc_count_r;

`ifndef SYNTHESIS
  a_dispatch_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dispatch_valid && !o_dispatch_ready |=> i_dispatch_valid && $stable(
      i_dispatch
  ))
  else $error("nh_csr: dispatch changed before it was taken");

  a_dispatch_free_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dispatch_take |-> !active_r[i_dispatch.slot])
  else $error("nh_csr: dispatch into a slot still in use");

  a_err_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_err_valid && !i_err_ready |=> o_err_valid && $stable(
      o_err_event
  ))
  else $error("nh_csr: error event changed before it was taken");

  a_token_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_token_valid && !i_token_ready |=> o_token_valid && $stable(
      o_token
  ))
  else $error("nh_csr: token changed before it was taken");

  a_eoj_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      eoj |-> active_r[eoj_job] && outstanding_r[eoj_job] == '0)
  else $error("nh_csr: job ended with reads outstanding");

  a_one_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) err_load |-> ending_r[record_job])
  else $error("nh_csr: error record for a job that has not ended");

  a_record_bag_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_err_valid |-> o_err_event.bag == '0)
  else $error("nh_csr: job-level error record with a bag number");

  a_ecc_carry_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      single_carry_r != 2'd3 && double_carry_r != 2'd3)
  else $error("nh_csr: ECC count carry overflow");

  a_bases_one_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bases_start |-> !bases_busy)
  else $error("nh_csr: bases stream started while busy");

  a_rows_one_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rows_start |-> !rows_busy)
  else $error("nh_csr: row list stream started while busy");

  a_update_entries :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      eoj && i_job_ctx[eoj_job].update |-> closed_r[eoj_job] <= (BAG_W + 1)'(
      i_job_ctx[eoj_job].num_bags
  ))
  else $error("nh_csr: UPDATE closed more entries than it has");

  a_quiet_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_dispatch_ready && !o_ctrl_rd_req_valid
      && !o_token_valid && !o_err_valid)
  else $error("nh_csr: ready or valid during reset");
`endif

endmodule
