// Job slots and their aborts. A slot is taken by a job at dispatch, marked
// sent once nh_csr has the job, and freed when its completion record retires.
// An abort or reset of a queue marks every busy slot of that queue, and a
// marked slot is aborted in nh_csr once it was sent there, one slot a cycle.
module nh_qmgr_slots
  import nh_pkg::*;
#(
    parameter int SLOTS = NUM_JOB_SLOTS,
    parameter int QUEUES = NUM_QUEUES,
    localparam int SLOT_W = (SLOTS > 1) ? $clog2(SLOTS) : 1,
    localparam int QUEUE_INDEX_W = (QUEUES > 1) ? $clog2(QUEUES) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Allocation
    output logic                     o_free_found,
    output logic [       SLOT_W-1:0] o_free_slot,
    input  logic                     i_alloc,
    input  logic [QUEUE_INDEX_W-1:0] i_alloc_queue,

    // Sent to nh_csr
    input logic              i_sent,
    input logic [SLOT_W-1:0] i_sent_slot,

    // Retired
    input logic              i_retire,
    input logic [SLOT_W-1:0] i_retire_slot,

    // Aborts
    input  logic [QUEUES-1:0] i_abort_req,
    output logic              o_abort_valid,
    output logic [SLOT_W-1:0] o_abort_slot,

    // Slot state
    output logic [SLOTS-1:0] o_busy,
    output logic [SLOTS-1:0] o_sent
);

  logic [ SLOTS-1:0]                    busy_r;
  logic [ SLOTS-1:0]                    sent_r;
  logic [ SLOTS-1:0][QUEUE_INDEX_W-1:0] queue_r;
  logic [ SLOTS-1:0]                    free_onehot;
  logic [ SLOTS-1:0]                    retiring;
  logic [ SLOTS-1:0]                    abort_hit;
  logic [ SLOTS-1:0]                    abort_pend_r;
  logic [ SLOTS-1:0]                    abort_ready;
  logic                                 abort_found;
  logic [SLOT_W-1:0]                    abort_pick;
  logic [ SLOTS-1:0]                    abort_onehot;
  logic                                 abort_valid_r;
  logic [SLOT_W-1:0]                    abort_slot_r;

  // Free slot
  nh_find_first #(
      .N(SLOTS)
  ) u_free_slot (
      .i_vec   (~busy_r),
      .o_found (o_free_found),
      .o_idx   (o_free_slot),
      .o_onehot(free_onehot)
  );

  // Slot table
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r  <= '0;
      sent_r  <= '0;
      queue_r <= '0;
    end else begin
      if (i_alloc) begin
        busy_r[o_free_slot]  <= 1'b1;
        sent_r[o_free_slot]  <= 1'b0;
        queue_r[o_free_slot] <= i_alloc_queue;
      end
      if (i_sent) begin
        sent_r[i_sent_slot] <= 1'b1;
      end
      if (i_retire) begin
        busy_r[i_retire_slot] <= 1'b0;
      end
    end
  end

  assign o_busy = busy_r;
  assign o_sent = sent_r;

  // A slot retiring now is left out, or a later job in it would be aborted
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      retiring[slot] = i_retire && int'(i_retire_slot) == slot;
      abort_hit[slot] = busy_r[slot] && !retiring[slot] && i_abort_req[queue_r[slot]]
          || i_alloc && int'(o_free_slot) == slot && i_abort_req[i_alloc_queue];
    end
  end

  // Aborts wait until the job was sent
  assign abort_ready = abort_pend_r & sent_r;

  nh_find_first #(
      .N(SLOTS)
  ) u_abort_pick (
      .i_vec   (abort_ready),
      .o_found (abort_found),
      .o_idx   (abort_pick),
      .o_onehot(abort_onehot)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      abort_pend_r  <= '0;
      abort_valid_r <= 1'b0;
      abort_slot_r  <= '0;
    end else begin
      abort_valid_r <= abort_found;
      abort_slot_r  <= abort_pick;
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (abort_hit[slot]) begin
          abort_pend_r[slot] <= 1'b1;
        end else if (abort_onehot[slot] || retiring[slot]) begin
          abort_pend_r[slot] <= 1'b0;
        end
      end
    end
  end

  assign o_abort_valid = abort_valid_r;
  assign o_abort_slot  = abort_slot_r;

  logic unused_slots;
  assign unused_slots = ^free_onehot;

`ifndef SYNTHESIS
  // A simulator may see a clock edge before reset is applied, so the checks
  // start with the first reset edge
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge i_clk) reset_seen <= reset_seen || !i_rst_n;

  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen) i_alloc |-> o_free_found)
  else $error("nh_qmgr_slots: job taken with no free slot");

  a_sent_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      i_sent |-> busy_r[i_sent_slot] && !sent_r[i_sent_slot])
  else $error("nh_qmgr_slots: slot %0d sent while free or sent already", i_sent_slot);

  a_retire_sent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      i_retire |-> busy_r[i_retire_slot] && sent_r[i_retire_slot])
  else $error("nh_qmgr_slots: slot %0d retired before it was sent", i_retire_slot);

  a_abort_sent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      abort_found |-> busy_r[abort_pick] && sent_r[abort_pick])
  else $error("nh_qmgr_slots: abort picked slot %0d, which holds no sent job", abort_pick);
`endif

endmodule
