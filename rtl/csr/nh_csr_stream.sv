// One pass over a job's offsets array, or over the bases of a delta job. We
// request 32-byte aligned bursts of up to 16 beats into a ring of 32 buffer
// entries, reserving every entry of a burst before it is requested, and read
// the ring back in order. A burst is read only once its last beat has landed,
// so a burst with a failed beat hands on none of its beats and opens no bag.
// That costs up to 15 cycles of latency on a burst whose beats come one a
// cycle. A job that ends early stops the requests, and the ring is cleared
// once every burst still in flight has come back.
module nh_csr_stream
  import nh_pkg::*;
  import nh_csr_pkg::*;
#(
    parameter read_kind_e KIND = KIND_CHECK
) (
    input logic i_clk,
    input logic i_rst_n,

    // Job
    input  logic                     i_start,
    input  logic [   JOB_SLOT_W-1:0] i_job,
    input  logic [       ADDR_W-1:0] i_addr,
    input  logic [  OFF_COUNT_W-1:0] i_count,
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

    // Buffer reads, decoded data two cycles after the grant
    output logic                   o_rd_valid,
    output logic [OFF_ENTRY_W-1:0] o_rd_entry,
    input  logic                   i_rd_grant,
    input  logic [     WORD_W-1:0] i_rd_data,
    input  logic                   i_rd_single,
    input  logic                   i_rd_double,

    // Beats in order
    output logic      o_beat_valid,
    input  logic      i_beat_ready,
    output off_beat_t o_beat
);

  localparam int OUT_DEPTH = 4;
  localparam int OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int END_W = BEAT_BYTES_W + OFF_COUNT_W + 4;
  localparam int BURSTS = 8;
  localparam int BURST_PTR_W = $clog2(BURSTS);

  typedef struct packed {
    logic [LANE_W-1:0] lane_lo;
    logic [LANE_W-1:0] lane_hi;
    logic [OFF_POS_W-1:0] pos;
    logic last;
  } beat_info_t;

  logic                                            busy_r;
  logic                                            busy_nxt;
  logic       [   JOB_SLOT_W-1:0]                  job_r;
  logic                                            idx64_r;
  logic       [       LANE_W-1:0]                  first_lane_r;
  logic       [       LANE_W-1:0]                  last_lane_r;

  logic       [  BEAT_ADDR_W-1:0]                  req_addr_r;
  logic       [  BEAT_ADDR_W-1:0]                  req_addr_nxt;
  logic       [      BEATS_W-1:0]                  req_left_r;
  logic       [      BEATS_W-1:0]                  req_left_nxt;
  logic       [    OFF_POS_W-1:0]                  req_pos_r;
  logic       [    OFF_POS_W-1:0]                  req_pos_nxt;
  logic                                            req_first_r;
  logic                                            req_first_nxt;

  logic       [  OFF_ENTRY_W-1:0]                  write_ptr_r;
  logic       [  OFF_ENTRY_W-1:0]                  write_ptr_nxt;
  logic       [  OFF_ENTRY_W-1:0]                  read_ptr_r;
  logic       [  OFF_ENTRY_W-1:0]                  read_ptr_nxt;
  logic       [   OFF_USED_W-1:0]                  used_r;
  logic       [   OFF_USED_W-1:0]                  used_nxt;
  logic       [    OFF_BEATS-1:0]                  landed_r;
  logic       [    OFF_BEATS-1:0]                  landed_nxt;
  logic       [OUTSTANDING_W-1:0]                  outstanding_r;
  logic       [OUTSTANDING_W-1:0]                  outstanding_nxt;

  // Last entry of each burst in the ring, oldest first
  logic       [       BURSTS-1:0][OFF_ENTRY_W-1:0] burst_end_r;
  logic       [  BURST_PTR_W-1:0]                  burst_head_r;
  logic       [  BURST_PTR_W-1:0]                  burst_head_nxt;
  logic       [  BURST_PTR_W-1:0]                  burst_tail_r;
  logic       [  BURST_PTR_W-1:0]                  burst_tail_nxt;
  logic       [    BURST_PTR_W:0]                  burst_count_r;
  logic       [    BURST_PTR_W:0]                  burst_count_nxt;
  logic       [  OFF_ENTRY_W-1:0]                  head_end;
  logic                                            head_complete;

  logic       [      BEATS_W-1:0]                  read_left_r;
  logic       [      BEATS_W-1:0]                  read_left_nxt;
  logic       [    OFF_POS_W-1:0]                  read_pos_r;
  logic       [    OFF_POS_W-1:0]                  read_pos_nxt;
  logic                                            read_first_r;
  logic                                            read_first_nxt;
  logic       [              1:0]                  pipe_valid_r;
  beat_info_t [              1:0]                  pipe_info_r;

  logic       [        END_W-1:0]                  array_end;
  logic       [       LANE_W-1:0]                  max_lane;
  logic                                            stopping;
  logic                                            finishing;
  logic       [   OFF_USED_W-1:0]                  free;
  logic       [    PAGE_BEAT_W:0]                  to_page;
  logic       [      BURST_W-1:0]                  burst;
  logic                                            req_fire;
  logic                                            read_fire;
  beat_info_t                                      read_info;
  logic       [    OFF_POS_W-1:0]                  burst_lanes;

  logic                                            out_push;
  logic                                            out_push_ready;
  logic                                            out_pop;
  logic                                            out_valid;
  off_beat_t                                       out_data;
  logic       [  OUT_COUNT_W-1:0]                  out_count;
  logic                                            out_empty;
  logic                                            unused_out_full;

  // Array shape at start
  assign array_end = END_W'(i_addr[BEAT_BYTES_W-1:0]) + (END_W'(i_count) << (i_idx64 ? 3 : 2)) - 1'b1;
  assign max_lane = idx64_r ? LANE_W'(LANES_64 - 1) : LANE_W'(LANES_32 - 1);

  assign stopping = busy_r && i_ending[job_r];
  assign finishing = busy_r && (stopping || read_left_r == '0) && outstanding_r == '0
      && pipe_valid_r == '0 && out_empty;

  // Whole bursts only, never across 4 KiB
  assign free = OFF_USED_W'(OFF_BEATS) - used_r;
  assign to_page = (PAGE_BEAT_W + 1)'(PAGE_BEATS) - {1'b0, req_addr_r[PAGE_BEAT_W-1:0]};

  always_comb begin
    burst = BURST_W'(BURST_MAX);
    if (req_left_r < BEATS_W'(burst)) begin
      burst = BURST_W'(req_left_r);
    end
    if (to_page < (PAGE_BEAT_W + 1)'(burst)) begin
      burst = BURST_W'(to_page);
    end
  end

  assign o_req_valid = busy_r && !stopping && req_left_r != '0 && free >= OFF_USED_W'(burst)
      && burst_count_r != (BURST_PTR_W + 1)'(BURSTS);
  assign req_fire = o_req_valid && i_req_take;

  always_comb begin
    o_req = '0;
    o_req.addr = req_addr_r;
    o_req.beats = burst;
    o_req.kind = KIND;
    o_req.job = job_r;
    o_req.entry = write_ptr_r;
    o_req.pos = POS_W'(req_pos_r);
  end

  // Lanes in the burst, less the ones ahead of the array in its first beat
  always_comb begin
    burst_lanes = idx64_r ? (OFF_POS_W'(burst) << 2) : (OFF_POS_W'(burst) << 3);
    if (req_first_r) begin
      burst_lanes = burst_lanes - OFF_POS_W'(first_lane_r);
    end
  end

  // Reads in order
  assign head_end = burst_end_r[burst_head_r];
  assign head_complete = burst_count_r != '0 && landed_r[head_end];
  assign o_rd_valid = busy_r && !stopping && read_left_r != '0 && landed_r[read_ptr_r]
      && head_complete
      && (out_count + OUT_COUNT_W'(pipe_valid_r[0]) + OUT_COUNT_W'(pipe_valid_r[1]))
      < OUT_COUNT_W'(OUT_DEPTH);
  assign o_rd_entry = read_ptr_r;
  assign read_fire = o_rd_valid && i_rd_grant;

  always_comb begin
    read_info = '0;
    read_info.lane_lo = read_first_r ? first_lane_r : '0;
    read_info.lane_hi = (read_left_r == BEATS_W'(1)) ? last_lane_r : max_lane;
    read_info.pos = read_pos_r;
    read_info.last = read_left_r == BEATS_W'(1);
  end

  // Next state
  always_comb begin
    busy_nxt = busy_r;
    req_addr_nxt = req_addr_r;
    req_left_nxt = req_left_r;
    req_pos_nxt = req_pos_r;
    req_first_nxt = req_first_r;
    write_ptr_nxt = write_ptr_r;
    read_ptr_nxt = read_ptr_r;
    used_nxt = used_r;
    landed_nxt = landed_r;
    outstanding_nxt = outstanding_r;
    read_left_nxt = read_left_r;
    read_pos_nxt = read_pos_r;
    read_first_nxt = read_first_r;
    burst_head_nxt = burst_head_r;
    burst_tail_nxt = burst_tail_r;
    burst_count_nxt = burst_count_r;

    if (req_fire) begin
      req_addr_nxt = req_addr_r + BEAT_ADDR_W'(burst);
      req_left_nxt = req_left_r - BEATS_W'(burst);
      req_pos_nxt = req_pos_r + burst_lanes;
      req_first_nxt = 1'b0;
      write_ptr_nxt = write_ptr_r + burst;
      used_nxt = used_nxt + OFF_USED_W'(burst);
      burst_tail_nxt = burst_tail_r + 1'b1;
      burst_count_nxt = burst_count_nxt + 1'b1;
    end

    if (read_fire) begin
      landed_nxt[read_ptr_r] = 1'b0;
      read_ptr_nxt = read_ptr_r + 1'b1;
      used_nxt = used_nxt - 1'b1;
      read_left_nxt = read_left_r - 1'b1;
      read_pos_nxt = read_pos_r + OFF_POS_W'(read_info.lane_hi - read_info.lane_lo) + 1'b1;
      read_first_nxt = 1'b0;
      if (read_ptr_r == head_end) begin
        burst_head_nxt  = burst_head_r + 1'b1;
        burst_count_nxt = burst_count_nxt - 1'b1;
      end
    end

    if (i_land_valid) begin
      landed_nxt[i_land_entry] = 1'b1;
    end
    outstanding_nxt = outstanding_r + OUTSTANDING_W'(req_fire)
        - OUTSTANDING_W'(i_land_valid && i_land_last);

    // Ring cleared when done, or when stopped and drained
    if (finishing) begin
      busy_nxt = 1'b0;
      write_ptr_nxt = '0;
      read_ptr_nxt = '0;
      used_nxt = '0;
      landed_nxt = '0;
      req_left_nxt = '0;
      read_left_nxt = '0;
      burst_head_nxt = '0;
      burst_tail_nxt = '0;
      burst_count_nxt = '0;
    end

    if (i_start) begin
      busy_nxt = 1'b1;
      req_addr_nxt = i_addr[ADDR_W-1:BEAT_BYTES_W];
      req_left_nxt = BEATS_W'(array_end >> BEAT_BYTES_W) + 1'b1;
      req_pos_nxt = '0;
      req_first_nxt = 1'b1;
      read_left_nxt = BEATS_W'(array_end >> BEAT_BYTES_W) + 1'b1;
      read_pos_nxt = '0;
      read_first_nxt = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      job_r <= '0;
      idx64_r <= 1'b0;
      first_lane_r <= '0;
      last_lane_r <= '0;
      req_addr_r <= '0;
      req_left_r <= '0;
      req_pos_r <= '0;
      req_first_r <= 1'b0;
      write_ptr_r <= '0;
      read_ptr_r <= '0;
      used_r <= '0;
      landed_r <= '0;
      outstanding_r <= '0;
      read_left_r <= '0;
      read_pos_r <= '0;
      read_first_r <= 1'b0;
      pipe_valid_r <= '0;
      pipe_info_r <= '0;
      burst_end_r <= '0;
      burst_head_r <= '0;
      burst_tail_r <= '0;
      burst_count_r <= '0;
    end else begin
      busy_r <= busy_nxt;
      req_addr_r <= req_addr_nxt;
      req_left_r <= req_left_nxt;
      req_pos_r <= req_pos_nxt;
      req_first_r <= req_first_nxt;
      write_ptr_r <= write_ptr_nxt;
      read_ptr_r <= read_ptr_nxt;
      used_r <= used_nxt;
      landed_r <= landed_nxt;
      outstanding_r <= outstanding_nxt;
      read_left_r <= read_left_nxt;
      read_pos_r <= read_pos_nxt;
      read_first_r <= read_first_nxt;
      pipe_valid_r <= {pipe_valid_r[0], read_fire};
      pipe_info_r <= {pipe_info_r[0], read_info};
      burst_head_r <= burst_head_nxt;
      burst_tail_r <= burst_tail_nxt;
      burst_count_r <= burst_count_nxt;
      if (req_fire) begin
        burst_end_r[burst_tail_r] <= write_ptr_r + OFF_ENTRY_W'(burst) - 1'b1;
      end
      if (i_start) begin
        job_r <= i_job;
        idx64_r <= i_idx64;
        first_lane_r <= i_idx64 ? LANE_W'(i_addr[BEAT_BYTES_W-1:3]) : i_addr[BEAT_BYTES_W-1:2];
        last_lane_r <= i_idx64 ? LANE_W'(array_end[BEAT_BYTES_W-1:3]) : array_end[BEAT_BYTES_W-1:2];
      end
    end
  end

  // Output queue. The consumer takes and drops every beat of a job that ends
  // early, so the queue empties before the ring is cleared.
  assign out_push = pipe_valid_r[1] && !stopping;

  always_comb begin
    out_data = '0;
    out_data.data = i_rd_data;
    out_data.lane_lo = pipe_info_r[1].lane_lo;
    out_data.lane_hi = pipe_info_r[1].lane_hi;
    out_data.pos = pipe_info_r[1].pos;
    out_data.last = pipe_info_r[1].last;
    out_data.corrected = i_rd_single;
    out_data.uncorrectable = i_rd_double;
  end

  assign out_pop = out_valid && i_beat_ready;

  nh_fifo #(
      .WIDTH($bits(off_beat_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(out_push),
      .o_push_ready(out_push_ready),
      .i_push_data (out_data),
      .o_pop_valid (out_valid),
      .i_pop_ready (out_pop),
      .o_pop_data  (o_beat),
      .o_count     (out_count),
      .o_empty     (out_empty),
      .o_full      (unused_out_full)
  );

  assign o_beat_valid = out_valid;
  assign o_busy = busy_r;

`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !busy_r)
  else $error("nh_csr_stream: start while busy");

  a_count_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> i_count != '0)
  else $error("nh_csr_stream: empty array");

  a_out_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_push |-> out_push_ready)
  else $error("nh_csr_stream: output queue overflow");

  a_used_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) used_r <= OFF_USED_W'(OFF_BEATS))
  else $error("nh_csr_stream: more entries reserved than the ring holds");

  a_land_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_land_valid |-> busy_r && outstanding_r != '0 && !landed_r[i_land_entry])
  else $error("nh_csr_stream: beat landed on an entry not waiting for one");

  a_burst_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_req_valid |-> o_req.beats != '0 && int'(o_req.beats) <= BURST_MAX
      && int'(o_req.addr[PAGE_BEAT_W-1:0]) + int'(o_req.beats) <= PAGE_BEATS)
  else $error("nh_csr_stream: burst empty, too long or across 4 KiB");

  a_idle_ring_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !busy_r |-> used_r == '0 && outstanding_r == '0 && landed_r == '0 && out_empty)
  else $error("nh_csr_stream: entries still reserved after the pass");

  a_read_whole_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      read_fire |-> burst_count_r != '0 && landed_r[head_end]
      && OFF_ENTRY_W'(head_end - read_ptr_r) < OFF_ENTRY_W'(BURST_MAX))
  else $error("nh_csr_stream: beat read before its burst had landed");

  a_bursts_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !busy_r |-> burst_count_r == '0)
  else $error("nh_csr_stream: burst list not cleared after the pass");

  a_drained_on_stop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stopping && o_beat_valid |-> i_beat_ready)
  else $error("nh_csr_stream: consumer kept a beat of a stopped job");

  a_beat_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_beat_valid && !i_beat_ready |=> o_beat_valid && $stable(
      o_beat
  ))
  else $error("nh_csr_stream: beat changed before it was taken");
`endif

endmodule
