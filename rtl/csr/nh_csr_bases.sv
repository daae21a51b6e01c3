// Bag bases of a delta job, or the trained row numbers of an UPDATE. A fourth
// control stream reads the job's B bases (U row numbers) in order alongside
// the second offsets pass, into a ring of its own in SECDED storage, and
// each bag from the opener picks up its base here on its way to the window.
// Such a bag goes on only with its base, and a base read from an
// uncorrectable word ends the job instead.
module nh_csr_bases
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
    input  logic [NUM_JOB_SLOTS-1:0] i_ending,
    output logic                     o_busy,

    // Burst requests
    output logic      o_req_valid,
    input  logic      i_req_take,
    output read_req_t o_req,

    // Landed beats
    input logic                   i_land_valid,
    input logic [OFF_ENTRY_W-1:0] i_land_entry,
    input logic                   i_land_last,
    input logic [     CODE_W-1:0] i_land_code,

    // Bags from the opener
    input  logic       i_item_valid,
    output logic       o_item_ready,
    input  open_item_t i_item,

    // Bags with their bases, to the window
    output logic       o_item_valid,
    input  logic       i_item_ready,
    output open_item_t o_item,

    // Uncorrectable base word, and corrected and uncorrectable words
    output end_req_t o_end,
    output logic     o_ecc_single,
    output logic     o_ecc_double
);

  logic                        rd_valid;
  logic      [OFF_ENTRY_W-1:0] rd_entry;
  logic      [     CODE_W-1:0] rdata;
  logic                        read_r;
  logic      [     CODE_W-1:0] code_r;
  logic      [     WORD_W-1:0] word;
  logic                        single;
  logic                        double;
  logic      [            2:0] unused_single_count;

  logic                        beat_valid;
  logic                        beat_ready;
  off_beat_t                   beat;
  logic      [ JOB_SLOT_W-1:0] job_r;
  logic      [      BAG_W-1:0] count_r;
  logic                        idx64_r;
  logic      [     LANE_W-1:0] lane_r;
  logic                        lane_started_r;
  logic      [     LANE_W-1:0] lane;
  base_t                       base;
  logic                        stopping;

  logic                        want;
  logic                        base_ok;
  logic                        take;
  logic      [      BAG_W-1:0] next_bag_r;

  // Stream of 32-bit bases
  nh_csr_stream #(
      .KIND(KIND_BASE)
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
      .o_rd_valid  (rd_valid),
      .o_rd_entry  (rd_entry),
      .i_rd_grant  (rd_valid),
      .i_rd_data   (word),
      .i_rd_single (single),
      .i_rd_double (double),
      .o_beat_valid(beat_valid),
      .i_beat_ready(beat_ready),
      .o_beat      (beat)
  );

  // Ring storage, read a cycle after the grant and decoded in the next
  nh_ram_1r1w #(
      .DEPTH     (OFF_BEATS),
      .WIDTH     (CODE_W),
      .HOLD_RDATA(1'b0)
  ) u_ram (
      .i_clk  (i_clk),
      .i_re   (i_rst_n && rd_valid),
      .i_raddr(rd_entry),
      .o_rdata(rdata),
      .i_we   (i_land_valid),
      .i_waddr(i_land_entry),
      .i_wdata(i_land_code)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_r <= 1'b0;
    end else begin
      read_r <= rd_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_r) begin
      code_r <= rdata;
    end
  end

  nh_secded_dec_wide #(
      .DATA_W   (WORD_W),
      .GRANULE_W(GRANULE_W)
  ) u_dec (
      .i_code        (code_r),
      .o_data        (word),
      .o_single      (single),
      .o_double      (double),
      .o_single_count(unused_single_count)
  );

  // Next base of the beat at the head
  assign lane = lane_started_r ? lane_r : beat.lane_lo;
  assign stopping = o_busy && i_ending[job_r];

  // An int64 row number takes its low word, whose high word the first pass
  // found zero
  always_comb begin
    base = '0;
    base.value = idx64_r ? beat.data[lane[1:0]*64+:32] : beat.data[lane*32+:32];
    base.bag = BAG_W'(beat.pos + OFF_POS_W'(lane - beat.lane_lo));
  end

  // Join. A bag of a job that has ended goes on without its base, so that the
  // window drops it. The base is attached to every delta bag all the same,
  // because the window needs a waiting bag to hold still for the one cycle
  // in which its job's end arrives.
  assign want = i_item_valid && !i_item.eoj && (i_item.bag.delta || i_item.bag.update)
      && !i_ending[i_item.bag.job];
  assign base_ok = beat_valid && !beat.uncorrectable;
  assign o_item_valid = i_item_valid && (!want || base_ok);
  assign o_item_ready = i_item_ready && (!want || base_ok);
  assign take = want && base_ok && i_item_ready;

  always_comb begin
    o_item = i_item;
    if (!i_item.eoj && (i_item.bag.delta || i_item.bag.update)) begin
      o_item.bag.base = base.value;
    end
  end

  // A beat goes once its last base is taken, or at once for a job that ended
  assign beat_ready = (take && lane == beat.lane_hi) || (beat_valid && stopping);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_r <= '0;
      count_r <= '0;
      idx64_r <= 1'b0;
      lane_r <= '0;
      lane_started_r <= 1'b0;
      next_bag_r <= '0;
    end else begin
      if (i_start) begin
        job_r <= i_job;
        count_r <= i_count;
        idx64_r <= i_idx64;
        lane_started_r <= 1'b0;
        next_bag_r <= '0;
      end else if (take) begin
        lane_r <= lane + 1'b1;
        lane_started_r <= lane != beat.lane_hi;
        next_bag_r <= next_bag_r + 1'b1;
      end else if (beat_valid && stopping) begin
        lane_started_r <= 1'b0;
      end
    end
  end

  // The first base a bag takes from a beat counts its corrected word, and the
  // bag that meets an uncorrectable word ends the job
  assign o_ecc_single = take && !lane_started_r && beat.corrected;
  assign o_ecc_double = o_end.valid;

  always_comb begin
    o_end = '0;
    o_end.valid = want && beat_valid && beat.uncorrectable;
    o_end.job = i_item.bag.job;
    o_end.reason = ERR_CSR_ECC;
    o_end.pos = POS_W'(beat.pos);
  end

  logic unused_bits;
  assign unused_bits = ^{beat.last, count_r};

`ifndef SYNTHESIS
  a_take_own_base :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take |-> base.bag == i_item.bag.bag && i_item.bag.job == job_r)
  else $error("nh_csr_bases: bag %0d took the base of bag %0d", i_item.bag.bag, base.bag);

  a_base_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> base.bag == next_bag_r)
  else $error("nh_csr_bases: base %0d out of bag order", base.bag);

  a_bad_word_own_bag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_end.valid |-> !lane_started_r && i_item.bag.bag == base.bag)
  else $error("nh_csr_bases: bag %0d met the bad word of bag %0d", i_item.bag.bag, base.bag);

  a_every_base_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $fell(
      o_busy
  ) && !i_ending[job_r] |-> next_bag_r == count_r)
  else $error("nh_csr_bases: stream ended with %0d of %0d bases taken", next_bag_r, count_r);

  a_no_base_past_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> next_bag_r < count_r)
  else $error("nh_csr_bases: more bases taken than the job has bags");

  a_delta_bag_has_base :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_item_valid && !o_item.eoj && (o_item.bag.delta || o_item.bag.update)
      && !i_ending[o_item.bag.job] |-> o_busy && beat_valid && !beat.uncorrectable)
  else $error("nh_csr_bases: bag passed on without its base");

  a_base_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      beat_valid && !beat_ready |=> beat_valid && $stable(
      beat
  ))
  else $error("nh_csr_bases: base beat changed before it was used up");
`endif

endmodule
