// Descriptor rings. Each queue keeps one fetched descriptor in a holding
// register. A queue with an empty holding register, a ring entry and room for
// one more completion entry asks for a fetch, the fetches take turns, and the
// two beats read by nh_qmgr_rd fill the register. The promise count holds the
// completion entries owed to descriptors fetched but not yet retired.
module nh_qmgr_ring
  import nh_pkg::*;
  import nh_qmgr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Queue state
    input queue_cfg_t [NUM_QUEUES-1:0]                 i_queue_cfg,
    input logic       [NUM_QUEUES-1:0]                 i_pause,
    input logic       [NUM_QUEUES-1:0]                 i_resetting,
    input logic       [NUM_QUEUES-1:0]                 i_settling,
    input logic       [NUM_QUEUES-1:0]                 i_reset_done,
    input logic       [NUM_QUEUES-1:0][RING_PTR_W-1:0] i_cpl_tail,
    input logic       [NUM_QUEUES-1:0]                 i_taken,
    input logic       [NUM_QUEUES-1:0]                 i_retired,

    // Fetch requests to the control master
    output logic               o_fetch_valid,
    input  logic               i_fetch_ready,
    output logic [QUEUE_W-1:0] o_fetch_queue,
    output logic [ ADDR_W-1:0] o_fetch_addr,

    // Fetch beats
    input logic                          i_beat_valid,
    input logic                          i_beat_second,
    input logic        [CTRL_DATA_W-1:0] i_beat_data,
    input logic                          i_fetch_end,
    input err_reason_e                   i_fetch_reason,
    input logic        [    QUEUE_W-1:0] i_beat_queue,

    // Holding registers
    output hold_state_e [NUM_QUEUES-1:0]                 o_hold_state,
    output job_desc_t   [NUM_QUEUES-1:0]                 o_hold_desc,
    output err_reason_e [NUM_QUEUES-1:0]                 o_hold_reason,
    output logic        [NUM_QUEUES-1:0][RING_PTR_W-1:0] o_ring_head
);

  localparam int CPL_SIZE_W = RING_PTR_W + RING_SIZE_W + 1;

  hold_state_e [NUM_QUEUES-1:0]                 hold_state_r;
  job_desc_t   [NUM_QUEUES-1:0]                 hold_desc_r;
  err_reason_e [NUM_QUEUES-1:0]                 hold_reason_r;
  logic        [NUM_QUEUES-1:0][RING_PTR_W-1:0] ring_head_r;
  logic        [NUM_QUEUES-1:0][ PROMISE_W-1:0] promised_r;
  logic        [NUM_QUEUES-1:0]                 fetch_ok_r;
  logic        [NUM_QUEUES-1:0]                 fetch_ok_nxt;
  logic        [NUM_QUEUES-1:0][  RING_PTR_W:0] cpl_used;
  logic        [NUM_QUEUES-1:0][CPL_SIZE_W-1:0] cpl_size;
  logic        [NUM_QUEUES-1:0]                 fetch_req;
  logic        [NUM_QUEUES-1:0]                 fetched;
  logic        [NUM_QUEUES-1:0]                 fetch_grant;
  logic        [   QUEUE_W-1:0]                 fetch_grant_idx;
  logic                                         fetch_any;
  logic                                         fetch_load;
  logic                                         fetch_valid_r;
  logic        [   QUEUE_W-1:0]                 fetch_queue_r;
  logic        [    ADDR_W-1:0]                 fetch_addr_r;
  logic        [RING_PTR_W-1:0]                 fetch_mask;

  // Fetch while the ring has entries and a completion entry can be promised
  always_comb begin
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      cpl_used[queue] = {1'b0, i_cpl_tail[queue] - i_queue_cfg[queue].cpl_head}
          + (RING_PTR_W + 1)'(promised_r[queue]);
      cpl_size[queue] = CPL_SIZE_W'(1) << i_queue_cfg[queue].cpl_size_log2;
      fetch_ok_nxt[queue] = i_queue_cfg[queue].enable && !i_pause[queue]
          && !i_resetting[queue] && !i_settling[queue]
          && i_queue_cfg[queue].ring_size_log2 != '0
          && i_queue_cfg[queue].ring_tail != ring_head_r[queue]
          && CPL_SIZE_W'(cpl_used[queue]) < cpl_size[queue];
      fetch_req[queue] = fetch_ok_r[queue] && hold_state_r[queue] == HOLD_EMPTY
          && !i_resetting[queue];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_ok_r <= '0;
    end else begin
      fetch_ok_r <= fetch_ok_nxt;
    end
  end

  // Fetch arbitration
  nh_rr_arb #(
      .N(NUM_QUEUES)
  ) u_fetch_arb (
      .i_clk,
      .i_rst_n,
      .i_req      (fetch_req),
      .i_take     (fetch_load),
      .o_grant    (fetch_grant),
      .o_grant_idx(fetch_grant_idx),
      .o_any      (fetch_any)
  );

  assign fetch_load = fetch_any && (!fetch_valid_r || i_fetch_ready);

  // Kept apart from the requests above to avoid a false combinational loop in
  // the simulator
  always_comb begin
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      fetched[queue] = fetch_load && int'(fetch_grant_idx) == queue;
    end
  end

  // Fetch request register
  always_comb begin
    fetch_mask = '1;
    if (i_queue_cfg[fetch_grant_idx].ring_size_log2 < RING_SIZE_W'(RING_PTR_W)) begin
      fetch_mask = ~(RING_PTR_W'('1) << i_queue_cfg[fetch_grant_idx].ring_size_log2);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_valid_r <= 1'b0;
    end else if (fetch_load) begin
      fetch_valid_r <= 1'b1;
    end else if (i_fetch_ready) begin
      fetch_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fetch_load) begin
      fetch_queue_r <= fetch_grant_idx;
      fetch_addr_r <= {
        i_queue_cfg[fetch_grant_idx].ring_base[ADDR_W-1:RING_ENTRY_SHIFT]
            + (ADDR_W - RING_ENTRY_SHIFT)'(ring_head_r[fetch_grant_idx] & fetch_mask),
        RING_ENTRY_SHIFT'(0)
      };
    end
  end

  assign o_fetch_valid = fetch_valid_r;
  assign o_fetch_queue = fetch_queue_r;
  assign o_fetch_addr  = fetch_addr_r;

  // Holding registers fill from the fetch beats
  always_ff @(posedge i_clk) begin
    if (i_beat_valid) begin
      if (i_beat_second) begin
        hold_desc_r[i_beat_queue] <= desc_from_beat1(hold_desc_r[i_beat_queue], i_beat_data);
      end else begin
        hold_desc_r[i_beat_queue] <= desc_from_beat0(hold_desc_r[i_beat_queue], i_beat_data);
      end
    end
  end

  // Holding state, ring head and promised entries
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int queue = 0; queue < NUM_QUEUES; queue++) begin
        hold_state_r[queue]  <= HOLD_EMPTY;
        hold_reason_r[queue] <= ERR_NONE;
      end
      ring_head_r <= '0;
      promised_r  <= '0;
    end else begin
      for (int queue = 0; queue < NUM_QUEUES; queue++) begin
        if (fetched[queue]) begin
          hold_state_r[queue] <= HOLD_FETCHING;
        end else if (i_fetch_end && int'(i_beat_queue) == queue) begin
          hold_state_r[queue]  <= HOLD_FULL;
          hold_reason_r[queue] <= i_fetch_reason;
          ring_head_r[queue]   <= ring_head_r[queue] + 1'b1;
        end else if (i_taken[queue]) begin
          hold_state_r[queue] <= HOLD_EMPTY;
        end

        promised_r[queue] <= promised_r[queue] + PROMISE_W'(fetched[queue])
            - PROMISE_W'(i_retired[queue]);

        if (i_reset_done[queue]) begin
          hold_state_r[queue] <= HOLD_EMPTY;
          ring_head_r[queue]  <= '0;
          promised_r[queue]   <= '0;
        end
      end
    end
  end

  assign o_hold_state  = hold_state_r;
  assign o_hold_desc   = hold_desc_r;
  assign o_hold_reason = hold_reason_r;
  assign o_ring_head   = ring_head_r;

  logic unused_ring;
  assign unused_ring = ^fetch_grant;

`ifndef SYNTHESIS
  // A simulator may see a clock edge before reset is applied, so the checks
  // start with the first reset edge
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge i_clk) reset_seen <= reset_seen || !i_rst_n;

  a_fetch_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      o_fetch_valid && !i_fetch_ready |=> o_fetch_valid && $stable(
      {o_fetch_queue, o_fetch_addr}
  ))
  else $error("nh_qmgr_ring: fetch request changed before it was accepted");

  a_beat_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      i_beat_valid || i_fetch_end |-> hold_state_r[i_beat_queue] == HOLD_FETCHING)
  else $error("nh_qmgr_ring: fetch beat for queue %0d, which is not fetching", i_beat_queue);

  for (genvar queue = 0; queue < NUM_QUEUES; queue++) begin : g_queue_checks
    a_promise_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
        promised_r[queue] <= PROMISE_W'(NUM_JOB_SLOTS + 1))
    else $error("nh_qmgr_ring: queue %0d promised more entries than it can hold", queue);
  end
`endif

endmodule
