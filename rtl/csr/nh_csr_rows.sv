// First-pass check of an UPDATE's row list. A stream of its own reads the U
// row numbers beside the offsets, and each beat is checked whole in one
// cycle: every row in 0 to LAST_ROW and above the one before it. We report
// how many rows have passed and the first failing position, and nh_csr_check
// weighs that against the offsets, since the lower position wins. The outcome
// holds until the check hands the job on (i_done).
module nh_csr_rows
  import nh_pkg::*;
  import nh_csr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Job
    input  logic                     i_start,
    input  logic [   JOB_SLOT_W-1:0] i_job,
    input  logic [       ADDR_W-1:0] i_addr,
    input  logic [        BAG_W-1:0] i_count,
    input  logic                     i_idx64,
    input  logic [    ROW_NUM_W-1:0] i_last_row,
    input  logic [NUM_JOB_SLOTS-1:0] i_ending,
    input  logic                     i_done,
    output logic                     o_busy,

    // Burst requests
    output logic      o_req_valid,
    input  logic      i_req_take,
    output read_req_t o_req,

    // Landed beats
    input logic                   i_land_valid,
    input logic [OFF_ENTRY_W-1:0] i_land_entry,
    input logic                   i_land_last,

    // Buffer reads, decoded data two cycles after the grant
    output logic                   o_rd_valid,
    output logic [OFF_ENTRY_W-1:0] o_rd_entry,
    input  logic                   i_rd_grant,
    input  logic [     WORD_W-1:0] i_rd_data,
    input  logic                   i_rd_single,
    input  logic                   i_rd_double,

    // Rows checked so far, and the first failure
    output logic        [OFF_POS_W-1:0] o_passed,
    output logic                        o_all,
    output logic                        o_fail,
    output err_reason_e                 o_fail_reason,
    output logic        [OFF_POS_W-1:0] o_fail_pos
);

  logic                               beat_valid;
  off_beat_t                          beat;
  logic        [JOB_SLOT_W-1:0]       job_r;
  logic        [     BAG_W-1:0]       count_r;
  logic                               idx64_r;
  logic        [ ROW_NUM_W-1:0]       last_row_r;
  logic                               ending;
  logic                               take;

  // Beat under check
  logic        [ ROW_NUM_W-1:0]       prev_r;
  logic                               has_prev_r;
  logic                               beat_valid_r;
  off_beat_t                          beat_r;
  logic        [ ROW_NUM_W-1:0]       beat_prev_r;
  logic                               beat_has_prev_r;

  // Per lane
  logic        [  LANES_32-1:0][31:0] lane_low;
  logic        [  LANES_32-1:0]       lane_high_bad;
  logic        [  LANES_32-1:0]       lane_fail;
  logic                               fail_found;
  logic        [    LANE_W-1:0]       fail_lane;
  logic        [  LANES_32-1:0]       unused_fail_onehot;

  // Outcome
  logic        [ OFF_POS_W-1:0]       passed_r;
  logic                               fail_r;
  err_reason_e                        fail_reason_r;
  logic        [ OFF_POS_W-1:0]       fail_pos_r;

  nh_csr_stream #(
      .KIND(KIND_ROWS)
  ) u_stream (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (i_start),
      .i_job       (i_job),
      .i_addr      (i_addr),
      .i_count     (OFF_COUNT_W'(i_count)),
      .i_idx64     (i_idx64),
      .i_ending    (i_ending),
      .o_busy      (o_busy),
      .o_req_valid (o_req_valid),
      .i_req_take  (i_req_take),
      .o_req       (o_req),
      .i_land_valid(i_land_valid),
      .i_land_entry(i_land_entry),
      .i_land_last (i_land_last),
      .o_rd_valid  (o_rd_valid),
      .o_rd_entry  (o_rd_entry),
      .i_rd_grant  (i_rd_grant),
      .i_rd_data   (i_rd_data),
      .i_rd_single (i_rd_single),
      .i_rd_double (i_rd_double),
      .o_beat_valid(beat_valid),
      .i_beat_ready(1'b1),
      .o_beat      (beat)
  );

  // Every beat is taken as it comes, and dropped after a failure or the end
  assign ending = i_ending[job_r];
  assign take   = beat_valid && !ending && !fail_r;

  // Lane values. A negative row or one past 2^32 - 1 fails on its high bits.
  always_comb begin
    for (int lane = 0; lane < LANES_32; lane++) begin
      if (idx64_r) begin
        if (lane < LANES_64) begin
          lane_low[lane] = beat_r.data[lane*64+:32];
          lane_high_bad[lane] = beat_r.data[lane*64+32+:32] != '0;
        end else begin
          lane_low[lane] = '0;
          lane_high_bad[lane] = 1'b0;
        end
      end else begin
        lane_low[lane] = beat_r.data[lane*32+:32];
        lane_high_bad[lane] = beat_r.data[lane*32+31];
      end
    end
  end

  // A row before a failing one was in range, so the order compares low words
  always_comb begin
    logic [31:0] prev;
    logic        has_prev;
    logic        used;
    for (int lane = 0; lane < LANES_32; lane++) begin
      used = LANE_W'(lane) >= beat_r.lane_lo && LANE_W'(lane) <= beat_r.lane_hi;
      if (lane == 0 || LANE_W'(lane) == beat_r.lane_lo) begin
        prev = beat_prev_r;
        has_prev = beat_has_prev_r;
      end else begin
        prev = lane_low[(lane+LANES_32-1)%LANES_32];
        has_prev = 1'b1;
      end
      lane_fail[lane] = used && (lane_high_bad[lane] || lane_low[lane] > last_row_r
          || (has_prev && lane_low[lane] <= prev));
    end
  end

  nh_find_first #(
      .N(LANES_32)
  ) u_first_fail (
      .i_vec   (lane_fail),
      .o_found (fail_found),
      .o_idx   (fail_lane),
      .o_onehot(unused_fail_onehot)
  );

  // Check stages
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_r <= '0;
      count_r <= '0;
      idx64_r <= 1'b0;
      last_row_r <= '0;
      prev_r <= '0;
      has_prev_r <= 1'b0;
      beat_valid_r <= 1'b0;
      beat_r <= '0;
      beat_prev_r <= '0;
      beat_has_prev_r <= 1'b0;
      passed_r <= '0;
      fail_r <= 1'b0;
      fail_reason_r <= ERR_NONE;
      fail_pos_r <= '0;
    end else begin
      beat_valid_r <= take;
      if (take) begin
        beat_r <= beat;
        beat_prev_r <= prev_r;
        beat_has_prev_r <= has_prev_r;
        prev_r <= idx64_r ? beat.data[beat.lane_hi[1:0]*64+:32] : beat.data[beat.lane_hi*32+:32];
        has_prev_r <= 1'b1;
      end

      if (beat_valid_r && !ending && !fail_r) begin
        if (beat_r.uncorrectable) begin
          fail_r <= 1'b1;
          fail_reason_r <= ERR_CSR_ECC;
          fail_pos_r <= beat_r.pos;
        end else if (fail_found) begin
          fail_r <= 1'b1;
          fail_reason_r <= ERR_ROWS_BAD;
          fail_pos_r <= beat_r.pos + OFF_POS_W'(fail_lane - beat_r.lane_lo);
        end else begin
          passed_r <= beat_r.pos + OFF_POS_W'(beat_r.lane_hi - beat_r.lane_lo) + 1'b1;
        end
      end

      if (i_start) begin
        job_r <= i_job;
        count_r <= i_count;
        idx64_r <= i_idx64;
        last_row_r <= i_last_row;
        has_prev_r <= 1'b0;
      end
      if (i_done) begin
        passed_r <= '0;
        fail_r   <= 1'b0;
      end
    end
  end

  assign o_passed = passed_r;
  assign o_all = passed_r == OFF_POS_W'(count_r);
  assign o_fail = fail_r;
  assign o_fail_reason = fail_reason_r;
  assign o_fail_pos = fail_pos_r;

  // Corrected words are counted where they are decoded
  logic unused_bits;
  assign unused_bits = ^{beat_r.corrected, beat_r.last};

`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !o_busy)
  else $error("nh_csr_rows: start while busy");

  a_passed_in_list :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) passed_r <= OFF_POS_W'(count_r))
  else $error("nh_csr_rows: more rows passed than the list holds");

  a_fail_after_passed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fail_r |-> fail_pos_r >= passed_r && fail_pos_r < OFF_POS_W'(count_r))
  else $error("nh_csr_rows: failure at a position already passed or past the list");

  a_lanes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      beat_valid_r |-> beat_r.lane_lo <= beat_r.lane_hi
      && (!idx64_r || int'(beat_r.lane_hi) < LANES_64))
  else $error("nh_csr_rows: bad lane range");

  a_beats_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      beat_valid_r && !ending && !fail_r |-> beat_r.pos == passed_r)
  else $error("nh_csr_rows: beat at position %0d after %0d rows passed", beat_r.pos, passed_r);
`endif

endmodule
