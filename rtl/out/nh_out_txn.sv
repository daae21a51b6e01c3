// Write transaction slots of the output master and their watchdog
//
// Each burst takes one of 32 slots, and its AWID is the slot with the slot's
// generation on top. The next free slot is looked for one cycle ahead, in
// rotation after the last one offered, so a burst start only reads registers.
// A slot older than the watchdog limit is retired through the error port, and
// retiring bumps its generation, so a response that comes later is late. The
// slot of the presented AW is not offered again until AW takes it, even once
// it is retired.
module nh_out_txn
  import nh_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic [WDOG_W-1:0] i_wdog,

    // Next free slot
    output logic                  o_free,
    output logic [ OUT_TXN_W-1:0] o_slot,
    output logic [  OUT_ID_W-1:0] o_id,
    input  logic                  i_take,
    input  logic [JOB_SLOT_W-1:0] i_take_job,
    input  logic [     BAG_W-1:0] i_take_bag,

    // Queued burst about to be presented, and the presented one
    input  logic [ OUT_ID_W-1:0] i_check_id,
    output logic                 o_check_live,
    input  logic                 i_hold_valid,
    input  logic [OUT_TXN_W-1:0] i_hold_slot,

    // Write responses
    input  logic                  i_b_fire,
    input  logic [  OUT_ID_W-1:0] i_b_id,
    input  logic                  i_b_resp_error,
    output logic                  o_b_match,
    output logic                  o_b_error,
    output logic                  o_b_late,
    output logic [JOB_SLOT_W-1:0] o_b_job,
    output logic [     BAG_W-1:0] o_b_bag,

    // Retirement, only while the error port is free
    input  logic                  i_err_free,
    output logic                  o_expire,
    output logic [ OUT_TXN_W-1:0] o_expire_slot,
    output logic [JOB_SLOT_W-1:0] o_expire_job,
    output logic [     BAG_W-1:0] o_expire_bag
);

  localparam int NUM_TXN = 1 << OUT_TXN_W;

  logic [  NUM_TXN-1:0]                 busy_r;
  logic [  NUM_TXN-1:0][ OUT_GEN_W-1:0] gen_r;
  logic [  NUM_TXN-1:0][    WDOG_W-1:0] age_r;
  logic [  NUM_TXN-1:0][JOB_SLOT_W-1:0] job_r;
  logic [  NUM_TXN-1:0][     BAG_W-1:0] bag_r;

  // Free slot search, one cycle ahead
  logic                                 free_r;
  logic [OUT_TXN_W-1:0]                 slot_r;
  logic [  NUM_TXN-1:0]                 search;
  logic                                 search_found;
  logic [OUT_TXN_W-1:0]                 search_idx;
  logic [OUT_TXN_W-1:0]                 search_slot;

  // The offered slot is searched last, so it is found again only while it is
  // the one free slot and nobody takes it
  always_comb begin
    for (int index = 0; index < NUM_TXN; index++) begin
      search[index] = !busy_r[OUT_TXN_W'(index)+slot_r+1'b1]
          && !(i_hold_valid && i_hold_slot == OUT_TXN_W'(index) + slot_r + 1'b1);
    end
    if (free_r) begin
      search[NUM_TXN-1] = 1'b0;
    end
  end

  nh_find_first #(
      .N(NUM_TXN)
  ) u_search (
      .i_vec(search),
      .o_found(search_found),
      .o_idx(search_idx),
      .o_onehot()
  );

  assign search_slot = search_idx + slot_r + 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_r <= 1'b0;
      slot_r <= '0;
    end else if (i_take || !free_r) begin
      free_r <= search_found;
      slot_r <= search_found ? search_slot : slot_r;
    end
  end

  assign o_free = free_r;
  assign o_slot = slot_r;
  assign o_id   = {gen_r[slot_r], slot_r};

  // Responses
  logic [OUT_TXN_W-1:0] b_slot;
  logic [OUT_GEN_W-1:0] b_gen;

  assign b_slot = i_b_id[OUT_TXN_W-1:0];
  assign b_gen = i_b_id[OUT_ID_W-1:OUT_TXN_W];
  assign o_b_match = i_b_fire && busy_r[b_slot] && (gen_r[b_slot] == b_gen);
  assign o_b_error = o_b_match && i_b_resp_error;
  assign o_b_late = i_b_fire && !o_b_match;
  assign o_b_job = job_r[b_slot];
  assign o_b_bag = bag_r[b_slot];

  // Watchdog
  logic [  NUM_TXN-1:0] expired;
  logic                 expire_found;
  logic [OUT_TXN_W-1:0] expire_idx;

  always_comb begin
    for (int index = 0; index < NUM_TXN; index++) begin
      expired[index] = busy_r[index] && (age_r[index] >= i_wdog);
    end
  end

  nh_find_first #(
      .N(NUM_TXN)
  ) u_expire_find (
      .i_vec(expired),
      .o_found(expire_found),
      .o_idx(expire_idx),
      .o_onehot()
  );

  // A response that needs the error port takes it first, and a response for
  // the expiring burst itself wins over its retirement
  assign o_expire = expire_found && i_err_free && !(o_b_late || o_b_error)
      && !(o_b_match && b_slot == expire_idx);
  assign o_expire_slot = expire_idx;
  assign o_expire_job = job_r[expire_idx];
  assign o_expire_bag = bag_r[expire_idx];

  // A queued burst is live while its slot holds its generation and is not
  // retired in this cycle. Expiry alone does not count, because a higher
  // limit written meanwhile ends it without a retirement.
  logic [OUT_TXN_W-1:0] check_slot;

  assign check_slot = i_check_id[OUT_TXN_W-1:0];
  assign o_check_live = busy_r[check_slot]
      && gen_r[check_slot] == i_check_id[OUT_ID_W-1:OUT_TXN_W]
      && !(o_expire && expire_idx == check_slot);

  // Slot state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= '0;
      gen_r  <= '0;
      age_r  <= '0;
      job_r  <= '0;
      bag_r  <= '0;
    end else begin
      for (int index = 0; index < NUM_TXN; index++) begin
        if (busy_r[index] && age_r[index] != '1) begin
          age_r[index] <= age_r[index] + 1'b1;
        end
      end
      if (i_take) begin
        busy_r[slot_r] <= 1'b1;
        age_r[slot_r]  <= '0;
        job_r[slot_r]  <= i_take_job;
        bag_r[slot_r]  <= i_take_bag;
      end
      if (o_b_match) begin
        busy_r[b_slot] <= 1'b0;
      end
      if (o_expire) begin
        busy_r[expire_idx] <= 1'b0;
        gen_r[expire_idx]  <= gen_r[expire_idx] + 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  a_take_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> free_r && !busy_r[slot_r])
  else $error("write slot %0d taken while busy or not offered", slot_r);

  // The offered slot stays free until taken: only a take sets busy
  a_offered_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) free_r |-> !busy_r[slot_r])
  else $error("offered write slot %0d is busy", slot_r);

  a_hold_not_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_hold_valid && !busy_r[i_hold_slot] |-> !(free_r && slot_r == i_hold_slot))
  else $error("write slot %0d offered while its AW is still presented", i_hold_slot);

  a_retire_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_expire |-> busy_r[expire_idx])
  else $error("idle write slot %0d retired", expire_idx);

  a_one_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(o_expire && o_b_match && b_slot == expire_idx))
  else $error("write slot %0d answered and retired in one cycle", expire_idx);

  // With nothing offered, any free slot is offered in the next cycle
  a_free_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !free_r && !i_take && (busy_r != '1) |=> free_r)
  else $error("a free write slot was not offered");
`endif

endmodule
