// Formal harness for nh_qmgr_slots: job slots held and released once, aborts
// and queue resets that end each affected job once, and the reset drain
module nh_fv_slots #(
    parameter  int SLOTS         = 4,
    parameter  int QUEUES        = 2,
    localparam int SLOT_W        = (SLOTS > 1) ? $clog2(SLOTS) : 1,
    localparam int QUEUE_INDEX_W = (QUEUES > 1) ? $clog2(QUEUES) : 1
) (
    input logic                     i_clk,
    input logic                     i_rst_n,
    input logic                     i_alloc,
    input logic [QUEUE_INDEX_W-1:0] i_alloc_queue,
    input logic                     i_sent,
    input logic [       SLOT_W-1:0] i_sent_slot,
    input logic                     i_retire,
    input logic [       SLOT_W-1:0] i_retire_slot,
    input logic [       QUEUES-1:0] i_queue_abort,
    input logic [       QUEUES-1:0] i_queue_reset,
    input logic                     i_track
);

  localparam int JOBS_W = $clog2(SLOTS + 1);
  localparam int WAIT_W = $clog2(SLOTS + 2);

  typedef enum logic [1:0] {
    TRACK_IDLE,
    TRACK_LIVE,
    TRACK_DONE
  } track_state_e;

  logic              free_found;
  logic [SLOT_W-1:0] free_slot;
  logic [QUEUES-1:0] abort_req;
  logic              abort_valid;
  logic [SLOT_W-1:0] abort_slot;
  logic [ SLOTS-1:0] busy;
  logic [ SLOTS-1:0] sent;

  assign abort_req = i_queue_abort | i_queue_reset;

  nh_qmgr_slots #(
      .SLOTS (SLOTS),
      .QUEUES(QUEUES)
  ) u_dut (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .o_free_found (free_found),
      .o_free_slot  (free_slot),
      .i_alloc      (i_alloc),
      .i_alloc_queue(i_alloc_queue),
      .i_sent       (i_sent),
      .i_sent_slot  (i_sent_slot),
      .i_retire     (i_retire),
      .i_retire_slot(i_retire_slot),
      .i_abort_req  (abort_req),
      .o_abort_valid(abort_valid),
      .o_abort_slot (abort_slot),
      .o_busy       (busy),
      .o_sent       (sent)
  );

  // Tracked job
  track_state_e                     track_r;
  logic         [       SLOT_W-1:0] track_slot_r;
  logic         [QUEUE_INDEX_W-1:0] track_queue_r;
  logic                             track_sent_r;
  logic                             track_live_prev_r;
  logic                             track_owed_r;
  logic                             track_hit_prev_r;
  logic         [       WAIT_W-1:0] track_wait_r;
  logic                             track_alloc;
  logic                             track_live;
  logic                             track_retire;
  logic                             track_hit;
  logic                             track_abort;
  logic                             track_waiting;

  assign track_alloc = i_alloc && i_track && track_r == TRACK_IDLE;
  assign track_live = track_r == TRACK_LIVE;
  assign track_retire = track_live && i_retire && i_retire_slot == track_slot_r;

  // An abort request of its queue reaches the job, unless it retires now
  assign track_hit = track_alloc && abort_req[i_alloc_queue]
      || track_live && !track_retire && abort_req[track_queue_r];

  // An abort names the slot one cycle after it was picked there
  assign track_abort = abort_valid && abort_slot == track_slot_r && track_live_prev_r;
  assign track_waiting = track_live && track_owed_r && track_sent_r && !track_abort;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      track_r           <= TRACK_IDLE;
      track_slot_r      <= '0;
      track_queue_r     <= '0;
      track_sent_r      <= 1'b0;
      track_live_prev_r <= 1'b0;
      track_owed_r      <= 1'b0;
      track_hit_prev_r  <= 1'b0;
      track_wait_r      <= '0;
    end else begin
      track_live_prev_r <= track_live;
      track_hit_prev_r  <= track_hit;

      case (track_r)
        TRACK_IDLE: begin
          if (track_alloc) begin
            track_r       <= TRACK_LIVE;
            track_slot_r  <= free_slot;
            track_queue_r <= i_alloc_queue;
            track_sent_r  <= 1'b0;
          end
        end
        TRACK_LIVE: begin
          if (track_retire) begin
            track_r <= TRACK_DONE;
          end
          if (i_sent && i_sent_slot == track_slot_r) begin
            track_sent_r <= 1'b1;
          end
        end
        default: track_r <= TRACK_IDLE;
      endcase

      // An abort picked in the cycle of a new request leaves that request owed
      if (track_alloc) begin
        track_owed_r <= track_hit;
      end else if (track_live) begin
        track_owed_r <= track_hit || track_owed_r && !(track_abort && !track_hit_prev_r);
      end else begin
        track_owed_r <= 1'b0;
      end

      // A new abort request may put other slots ahead again
      if (track_waiting && abort_req == '0) begin
        track_wait_r <= track_wait_r + 1'b1;
      end else begin
        track_wait_r <= '0;
      end
    end
  end

  // Queue reset drain, counted the way nh_qmgr counts its jobs
  logic [ SLOTS-1:0][QUEUE_INDEX_W-1:0] slot_queue_r;
  logic [QUEUES-1:0][       JOBS_W-1:0] jobs_r;
  logic [QUEUES-1:0]                    resetting_r;
  logic [QUEUES-1:0]                    drain_done;
  logic [ SLOTS-1:0]                    busy_prev_r;

  always_comb begin
    for (int queue = 0; queue < QUEUES; queue++) begin
      drain_done[queue] = resetting_r[queue] && !i_queue_reset[queue] && jobs_r[queue] == '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_queue_r <= '0;
      jobs_r       <= '0;
      resetting_r  <= '0;
      busy_prev_r  <= '0;
    end else begin
      busy_prev_r <= busy;
      if (i_alloc) begin
        slot_queue_r[free_slot] <= i_alloc_queue;
      end
      for (int queue = 0; queue < QUEUES; queue++) begin
        jobs_r[queue] <= jobs_r[queue] + JOBS_W'(i_alloc && int'(i_alloc_queue) == queue)
            - JOBS_W'(i_retire && int'(slot_queue_r[i_retire_slot]) == queue);
        if (i_queue_reset[queue]) begin
          resetting_r[queue] <= 1'b1;
        end else if (drain_done[queue]) begin
          resetting_r[queue] <= 1'b0;
        end
      end
    end
  end

`ifdef FORMAL
  logic first_r = 1'b1;
  logic track_done;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  assign track_done = track_r == TRACK_DONE;

  // Interface contract of nh_qmgr_disp and nh_qmgr_cpl
  always_comb begin
    if (first_r) begin
      m_reset_first : assume (!i_rst_n);
    end
    if (i_rst_n) begin
      m_alloc_free : assume (!i_alloc || free_found);
      m_alloc_resetting : assume (!i_alloc || !resetting_r[i_alloc_queue]);
      m_sent_busy : assume (!i_sent || busy[i_sent_slot] && !sent[i_sent_slot]);
      m_retire_sent : assume (!i_retire || busy[i_retire_slot] && sent[i_retire_slot]);
    end
  end

  always_comb begin
    if (i_rst_n && !first_r) begin
      a_slot_held :
      assert (!track_live || busy[track_slot_r] && sent[track_slot_r] == track_sent_r);
      a_no_reuse : assert (!(track_live && i_alloc && free_slot == track_slot_r));
      a_released : assert (!track_done || !busy[track_slot_r]);
      a_abort_owed : assert (!track_abort || track_owed_r);
      a_abort_busy : assert (!abort_valid || busy_prev_r[abort_slot]);
      a_abort_wait : assert (int'(track_wait_r) <= SLOTS);
      a_drain : assert (!(track_live && drain_done[track_queue_r]));
    end
  end

  always_comb begin
    c_abort_after_send : cover (i_rst_n && track_abort && track_wait_r == WAIT_W'(SLOTS));
    c_abort_again : cover (i_rst_n && track_abort && track_hit_prev_r);
    c_drain_done : cover (i_rst_n && track_done && drain_done[track_queue_r]);
  end
`else
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge i_clk) reset_seen <= reset_seen || !i_rst_n;

  m_alloc_free :
  assume property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      i_alloc |-> free_found && !resetting_r[i_alloc_queue])
  else $error("nh_fv_slots: job taken with no free slot or into a resetting queue");

  m_sent_busy :
  assume property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      i_sent |-> busy[i_sent_slot] && !sent[i_sent_slot])
  else $error("nh_fv_slots: slot %0d sent while free or sent already", i_sent_slot);

  m_retire_sent :
  assume property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      i_retire |-> busy[i_retire_slot] && sent[i_retire_slot])
  else $error("nh_fv_slots: slot %0d retired before it was sent", i_retire_slot);

  a_slot_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      track_live |-> busy[track_slot_r])
  else $error("nh_fv_slots: slot %0d freed before its job retired", track_slot_r);

  a_sent_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      track_live |-> sent[track_slot_r] == track_sent_r)
  else $error("nh_fv_slots: sent flag of slot %0d disagrees with its job", track_slot_r);

  a_no_reuse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      track_live && i_alloc |-> free_slot != track_slot_r)
  else $error("nh_fv_slots: slot %0d taken again while its job is live", track_slot_r);

  a_released :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      track_retire |=> !busy[track_slot_r])
  else $error("nh_fv_slots: slot %0d still busy after its job retired", track_slot_r);

  a_abort_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen) track_abort |-> track_owed_r)
  else $error("nh_fv_slots: abort to slot %0d with no abort request owed", abort_slot);

  a_abort_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      abort_valid |-> busy_prev_r[abort_slot])
  else $error("nh_fv_slots: abort to slot %0d, which held no job", abort_slot);

  a_abort_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      (track_waiting && abort_req == '0) [* SLOTS] |=> !track_waiting || abort_req != '0)
  else $error("nh_fv_slots: abort to slot %0d waited %0d cycles", track_slot_r, SLOTS + 1);

  a_drain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      track_live |-> !drain_done[track_queue_r])
  else
    $error(
        "nh_fv_slots: queue %0d drained with the job of slot %0d in flight",
        track_queue_r,
        track_slot_r
    );
`endif

endmodule
