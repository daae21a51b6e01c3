// List reads of the running prefetch command. We request 32-byte aligned
// reads of whole beats into a ring of flops, reserving every beat of a read
// before it is requested, and hand on the list elements in order, one a
// cycle. A read's beats are used only once the whole read has ended without
// an error, so a failed read and every read after it give no rows.
module nh_pf_list
  import nh_pkg::*;
  import nh_pf_pkg::*;
#(
    parameter int RING_BEATS  = PF_RING_BEATS,
    parameter int BURST_BEATS = PF_BURST_BEATS,
    parameter int READS       = PF_READS
) (
    input logic i_clk,
    input logic i_rst_n,

    // Command
    input logic                  i_start,
    input logic [    ADDR_W-1:0] i_addr,
    input logic                  i_idx64,
    input logic [PF_COUNT_W-1:0] i_count,
    input logic                  i_stop,
    input logic                  i_clear,

    // List reads
    output logic         o_list_req_valid,
    input  logic         i_list_req_ready,
    output ctrl_rd_req_t o_list_req,
    input  logic         i_list_rsp_valid,
    input  ctrl_rd_rsp_t i_list_rsp,

    // Rows in list order
    output logic      o_row_valid,
    input  logic      i_row_take,
    output hint_row_t o_row,

    // Read outcomes
    output logic                         o_fail_valid,
    output logic        [PF_COUNT_W-1:0] o_fail_pos,
    output err_reason_e                  o_fail_reason,
    output logic                         o_reads_open,
    output logic                         o_rows_held
);

  localparam int RING_W = $clog2(RING_BEATS);
  localparam int USED_W = $clog2(RING_BEATS + 1);
  localparam int READ_W = $clog2(READS);
  localparam int READ_COUNT_W = $clog2(READS + 1);
  localparam int BURST_W = $clog2(BURST_BEATS + 1);
  localparam int BEAT_ADDR_W = ADDR_W - PF_BEAT_BYTES_W;
  localparam int PAGE_W = BEAT_ADDR_W - PF_PAGE_BEAT_W;
  localparam int LIST_BEATS_W = PF_COUNT_W;
  localparam int END_W = PF_COUNT_W + 4;
  localparam int POS_W = PF_COUNT_W + 1;
  localparam int LANE_W = 3;
  localparam int ROW_FIFO_DEPTH = 2;
  localparam int ROW_COUNT_W = $clog2(ROW_FIFO_DEPTH + 1);

  // Command
  logic                                            active_r;
  logic                                            gen_r;
  logic                                            idx64_r;
  logic         [      LANE_W-1:0]                 first_lane_r;
  logic         [      LANE_W-1:0]                 max_lane;
  logic                                            failed_r;

  // Requests
  logic         [ BEAT_ADDR_W-1:0]                 req_addr_r;
  logic         [LIST_BEATS_W-1:0]                 req_left_r;
  logic         [       POS_W-1:0]                 req_pos_r;
  logic                                            req_first_r;
  logic                                            req_valid_r;
  ctrl_rd_req_t                                    req_r;
  logic         [       END_W-1:0]                 list_end;
  logic         [PF_PAGE_BEAT_W:0]                 to_page;
  logic         [PF_PAGE_BEAT_W:0]                 page_beat_end;
  logic         [      PAGE_W-1:0]                 next_page;
  logic         [     BURST_W-1:0]                 burst;
  logic         [       POS_W-1:0]                 burst_lanes;
  logic         [      USED_W-1:0]                 free;
  logic                                            req_form;

  // Ring and reads
  logic         [ CTRL_DATA_W-1:0]                 ring_r           [RING_BEATS];
  logic         [      RING_W-1:0]                 write_ptr_r;
  logic         [      RING_W-1:0]                 head_ptr_r;
  logic         [      USED_W-1:0]                 used_r;
  logic         [       READS-1:0]                 slot_busy_r;
  logic         [       READS-1:0]                 slot_ended_r;
  logic         [       READS-1:0]                 slot_failed_r;
  err_reason_e  [       READS-1:0]                 slot_reason_r;
  logic         [       READS-1:0][    RING_W-1:0] slot_start_r;
  logic         [       READS-1:0][    RING_W-1:0] slot_end_r;
  logic         [       READS-1:0][   BURST_W-1:0] slot_beats_r;
  logic         [       READS-1:0][   BURST_W-1:0] slot_landed_r;
  logic         [       READS-1:0][PF_COUNT_W-1:0] slot_pos_r;
  logic         [      READ_W-1:0]                 slot_head_r;
  logic         [      READ_W-1:0]                 slot_tail_r;
  logic         [READ_COUNT_W-1:0]                 slot_count_r;

  // Landing beats
  logic         [      READ_W-1:0]                 rsp_slot;
  logic                                            rsp_gen;
  logic                                            rsp_bad;
  logic                                            land;
  logic         [      RING_W-1:0]                 land_entry;
  err_reason_e                                     rsp_reason;

  // Staging rows
  logic         [      LANE_W-1:0]                 lane_r;
  logic         [  PF_COUNT_W-1:0]                 stage_pos_r;
  logic         [  PF_COUNT_W-1:0]                 stage_left_r;
  logic                                            head_ok;
  logic                                            head_last_beat;
  logic                                            beat_done;
  logic                                            stage;
  logic         [ CTRL_DATA_W-1:0]                 head_beat;
  hint_row_t                                       stage_row;
  logic                                            row_push_ready;
  logic         [ ROW_COUNT_W-1:0]                 unused_row_count;
  logic                                            row_empty;
  logic                                            unused_row_full;

  // List shape at start
  assign list_end = END_W'(i_addr[PF_BEAT_BYTES_W-1:0]) + (END_W'(i_count) << (i_idx64 ? 3 : 2))
      - 1'b1;
  assign max_lane = idx64_r ? LANE_W'(3) : LANE_W'(7);

  // Whole reads that fit the ring, never across 4 KiB
  assign free = USED_W'(RING_BEATS) - used_r;
  assign to_page = (PF_PAGE_BEAT_W + 1)'(PF_PAGE_BEATS) - {1'b0, req_addr_r[PF_PAGE_BEAT_W-1:0]};

  always_comb begin
    burst = BURST_W'(BURST_BEATS);
    if (req_left_r < LIST_BEATS_W'(BURST_BEATS)) begin
      burst = BURST_W'(req_left_r);
    end
    if (to_page < (PF_PAGE_BEAT_W + 1)'(burst)) begin
      burst = BURST_W'(to_page);
    end
  end

  // The page number steps only when a read ends its page
  assign page_beat_end = {1'b0, req_addr_r[PF_PAGE_BEAT_W-1:0]} + (PF_PAGE_BEAT_W + 1)'(burst);
  assign next_page = req_addr_r[BEAT_ADDR_W-1:PF_PAGE_BEAT_W] + 1'b1;

  always_comb begin
    burst_lanes = idx64_r ? (POS_W'(burst) << 2) : (POS_W'(burst) << 3);
    if (req_first_r) begin
      burst_lanes = burst_lanes - POS_W'(first_lane_r);
    end
  end

  assign req_form = active_r && !i_stop && !i_clear && !failed_r && req_left_r != '0 && !req_valid_r
      && slot_count_r != READ_COUNT_W'(READS) && free >= USED_W'(burst);

  // A request stays presented until it is taken, even for a dropped command
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r <= 1'b0;
      req_r <= '0;
    end else if (req_form) begin
      req_valid_r <= 1'b1;
      req_r.addr  <= {req_addr_r, PF_BEAT_BYTES_W'(0)};
      req_r.len   <= 8'(burst) - 8'd1;
      req_r.tag   <= CTRL_TAG_W'({gen_r, slot_tail_r});
    end else if (i_list_req_ready) begin
      req_valid_r <= 1'b0;
    end
  end

  assign o_list_req_valid = req_valid_r;
  assign o_list_req = req_r;

  // Beats land by tag at the next place of their read. A beat that names
  // no read of this command is left out (and caught by a_land_reserved).
  assign rsp_slot = i_list_rsp.tag[READ_W-1:0];
  assign rsp_gen = i_list_rsp.tag[READ_W];
  assign rsp_bad = i_list_rsp.err != RD_OK;
  assign land_entry = slot_start_r[rsp_slot] + RING_W'(slot_landed_r[rsp_slot]);
  assign rsp_reason = (i_list_rsp.err == RD_TIMEOUT) ? ERR_CSR_TIMEOUT : ERR_CSR_READ;

  assign land = i_list_rsp_valid && active_r && rsp_gen == gen_r && slot_busy_r[rsp_slot]
      && !slot_ended_r[rsp_slot];

  assign o_fail_valid = land && i_list_rsp.last && (slot_failed_r[rsp_slot] || rsp_bad);
  assign o_fail_pos = slot_pos_r[rsp_slot];
  assign o_fail_reason = slot_failed_r[rsp_slot] ? slot_reason_r[rsp_slot] : rsp_reason;

  always_ff @(posedge i_clk) begin
    if (land && !rsp_bad) begin
      ring_r[land_entry] <= i_list_rsp.data;
    end
  end

  // Rows leave the oldest read once it has ended whole and clean
  assign head_ok = slot_count_r != '0 && slot_ended_r[slot_head_r] && !slot_failed_r[slot_head_r];
  assign head_last_beat = head_ptr_r == slot_end_r[slot_head_r];
  assign beat_done = lane_r == max_lane || stage_left_r == PF_COUNT_W'(1);
  assign stage = active_r && !i_stop && !i_clear && stage_left_r != '0 && head_ok && row_push_ready;

  assign head_beat = ring_r[head_ptr_r];

  always_comb begin
    stage_row = '0;
    stage_row.pos = stage_pos_r;
    if (idx64_r) begin
      stage_row.row = head_beat[64*lane_r[1:0]+:64];
    end else begin
      stage_row.row = INDEX_W'($signed(head_beat[32*lane_r+:32]));
    end
  end

  // Command, request and ring state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      gen_r <= 1'b0;
      idx64_r <= 1'b0;
      first_lane_r <= '0;
      failed_r <= 1'b0;
      req_addr_r <= '0;
      req_left_r <= '0;
      req_pos_r <= '0;
      req_first_r <= 1'b0;
      write_ptr_r <= '0;
      head_ptr_r <= '0;
      used_r <= '0;
      slot_busy_r <= '0;
      slot_ended_r <= '0;
      slot_failed_r <= '0;
      slot_reason_r <= '{default: ERR_NONE};
      slot_start_r <= '0;
      slot_end_r <= '0;
      slot_beats_r <= '0;
      slot_landed_r <= '0;
      slot_pos_r <= '0;
      slot_head_r <= '0;
      slot_tail_r <= '0;
      slot_count_r <= '0;
      lane_r <= '0;
      stage_pos_r <= '0;
      stage_left_r <= '0;
    end else if (i_clear || i_start) begin
      active_r <= i_start;
      write_ptr_r <= '0;
      head_ptr_r <= '0;
      used_r <= '0;
      slot_busy_r <= '0;
      slot_ended_r <= '0;
      slot_failed_r <= '0;
      slot_landed_r <= '0;
      slot_head_r <= '0;
      slot_tail_r <= '0;
      slot_count_r <= '0;
      failed_r <= 1'b0;
      req_left_r <= '0;
      stage_left_r <= '0;
      if (i_start) begin
        gen_r <= !gen_r;
        idx64_r <= i_idx64;
        first_lane_r <= i_idx64 ? LANE_W'(i_addr[PF_BEAT_BYTES_W-1:3])
                                : i_addr[PF_BEAT_BYTES_W-1:2];
        req_addr_r <= i_addr[ADDR_W-1:PF_BEAT_BYTES_W];
        req_pos_r <= '0;
        req_first_r <= 1'b1;
        lane_r <= i_idx64 ? LANE_W'(i_addr[PF_BEAT_BYTES_W-1:3]) : i_addr[PF_BEAT_BYTES_W-1:2];
        stage_pos_r <= '0;
        stage_left_r <= i_count;
        if (i_count != '0) begin
          req_left_r <= LIST_BEATS_W'(list_end >> PF_BEAT_BYTES_W) + 1'b1;
        end
      end
    end else begin
      if (req_form) begin
        if (page_beat_end[PF_PAGE_BEAT_W]) begin
          req_addr_r <= {next_page, PF_PAGE_BEAT_W'(0)};
        end else begin
          req_addr_r[PF_PAGE_BEAT_W-1:0] <= page_beat_end[PF_PAGE_BEAT_W-1:0];
        end
        req_left_r <= req_left_r - LIST_BEATS_W'(burst);
        req_pos_r <= req_pos_r + burst_lanes;
        req_first_r <= 1'b0;
        write_ptr_r <= write_ptr_r + RING_W'(burst);
        slot_busy_r[slot_tail_r] <= 1'b1;
        slot_ended_r[slot_tail_r] <= 1'b0;
        slot_failed_r[slot_tail_r] <= 1'b0;
        slot_start_r[slot_tail_r] <= write_ptr_r;
        slot_end_r[slot_tail_r] <= write_ptr_r + RING_W'(burst) - 1'b1;
        slot_beats_r[slot_tail_r] <= burst;
        slot_landed_r[slot_tail_r] <= '0;
        slot_pos_r[slot_tail_r] <= PF_COUNT_W'(req_pos_r);
        slot_tail_r <= slot_tail_r + 1'b1;
      end

      if (land) begin
        slot_landed_r[rsp_slot] <= slot_landed_r[rsp_slot] + 1'b1;
        if (rsp_bad && !slot_failed_r[rsp_slot]) begin
          slot_failed_r[rsp_slot] <= 1'b1;
          slot_reason_r[rsp_slot] <= rsp_reason;
        end
        if (i_list_rsp.last) begin
          slot_ended_r[rsp_slot] <= 1'b1;
        end
      end

      // Later reads are not needed once any read has failed
      if (o_fail_valid) begin
        failed_r <= 1'b1;
      end

      if (stage) begin
        stage_pos_r <= stage_pos_r + 1'b1;
        stage_left_r <= stage_left_r - 1'b1;
        lane_r <= beat_done ? '0 : lane_r + 1'b1;
        if (beat_done) begin
          head_ptr_r <= head_ptr_r + 1'b1;
          if (head_last_beat) begin
            slot_busy_r[slot_head_r] <= 1'b0;
            slot_head_r <= slot_head_r + 1'b1;
          end
        end
      end

      used_r <= used_r + (req_form ? USED_W'(burst) : '0) - USED_W'(stage && beat_done);
      slot_count_r <= slot_count_r + READ_COUNT_W'(req_form)
          - READ_COUNT_W'(stage && beat_done && head_last_beat);
    end
  end

  // Rows toward the address generator. A stopped command's rows are
  // discarded here, one a cycle.
  nh_fifo #(
      .WIDTH($bits(hint_row_t)),
      .DEPTH(ROW_FIFO_DEPTH)
  ) u_rows (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(stage),
      .o_push_ready(row_push_ready),
      .i_push_data (stage_row),
      .o_pop_valid (o_row_valid),
      .i_pop_ready (i_row_take || i_stop),
      .o_pop_data  (o_row),
      .o_count     (unused_row_count),
      .o_empty     (row_empty),
      .o_full      (unused_row_full)
  );

  assign o_reads_open = |(slot_busy_r & ~slot_ended_r);
  assign o_rows_held  = !row_empty;

  if (RING_BEATS != 1 << RING_W || READS != 1 << READ_W) begin : g_bad_ring
    $fatal(1, "nh_pf_list: RING_BEATS and READS must be powers of two");
  end

  if (BURST_BEATS > RING_BEATS || BURST_BEATS > 16 || READ_W + 1 > CTRL_TAG_W) begin : g_bad_sizes
    $fatal(1, "nh_pf_list: a read must fit the ring, 16 beats and the tag");
  end

`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !active_r && !o_reads_open)
  else $error("nh_pf_list: start while a command is loaded");

  a_clear_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_clear |-> !o_reads_open && !req_valid_r && row_empty)
  else $error("nh_pf_list: ring cleared with a read open or a row held");

  a_req_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_list_req_valid && !i_list_req_ready |=> o_list_req_valid && $stable(
      o_list_req
  ))
  else $error("nh_pf_list: list read changed before it was taken");

  a_req_shape :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_list_req_valid |-> int'(o_list_req.len) < BURST_BEATS
      && o_list_req.addr[PF_BEAT_BYTES_W-1:0] == '0
      && int'(o_list_req.addr[PF_PAGE_BEAT_W+PF_BEAT_BYTES_W-1:PF_BEAT_BYTES_W])
      + int'(o_list_req.len) < PF_PAGE_BEATS)
  else $error("nh_pf_list: list read too long, unaligned or across 4 KiB");

  a_used_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(used_r) <= RING_BEATS)
  else $error("nh_pf_list: more beats reserved than the ring holds");

  a_land_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_list_rsp_valid |-> active_r && rsp_gen == gen_r && slot_busy_r[rsp_slot]
      && !slot_ended_r[rsp_slot] && slot_landed_r[rsp_slot] < slot_beats_r[rsp_slot]
      && !(req_valid_r && req_r.tag[READ_W-1:0] == rsp_slot))
  else $error("nh_pf_list: list beat for no reserved place");

  a_last_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_list_rsp_valid && !i_list_rsp.last && !rsp_bad
      |-> slot_landed_r[rsp_slot] + 1'b1 < slot_beats_r[rsp_slot])
  else $error("nh_pf_list: list read ran past its last beat");

  a_clean_read_whole :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      head_ok |-> slot_landed_r[slot_head_r] == slot_beats_r[slot_head_r])
  else $error("nh_pf_list: read ended clean without all its beats");

  a_stage_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stage |-> used_r != '0)
  else $error("nh_pf_list: row read from an empty ring");

  a_slots_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(slot_count_r) <= READS)
  else $error("nh_pf_list: more reads than slots");
`endif

endmodule
