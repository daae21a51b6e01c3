// Transaction slots of one control-master direction with their ID generations
// and watchdog. Every busy slot counts its age from allocation and all ages are
// compared with the limit in parallel. An age matrix orders the busy slots, so
// the oldest expired one is retired first, one per cycle, and its generation
// advances so that a late response no longer matches.
module nh_qmgr_wdog
  import nh_pkg::*;
#(
    parameter  int N     = 16,
    localparam int IDX_W = $clog2(N)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [WDOG_W-1:0] i_limit,

    // Allocation and normal end
    input logic             i_alloc_valid,
    input logic [IDX_W-1:0] i_alloc_idx,
    input logic             i_done_valid,
    input logic [IDX_W-1:0] i_done_idx,

    // Retirement, held off by the user while a response for the oldest
    // expired slot is being handled. A transaction that never reached its
    // channel keeps its generation.
    input  logic             i_retire_enable,
    input  logic             i_retire_keep_gen,
    output logic             o_expired,
    output logic             o_retire_valid,
    output logic [IDX_W-1:0] o_retire_idx,

    output logic [N-1:0]                 o_busy,
    output logic [N-1:0][CTRL_GEN_W-1:0] o_gen
);

  logic [N-1:0]                 busy_r;
  logic [N-1:0]                 busy_nxt;
  logic [N-1:0][CTRL_GEN_W-1:0] gen_r;
  logic [N-1:0][    WDOG_W-1:0] age_r;
  logic [N-1:0]                 expired_r;
  logic [N-1:0][         N-1:0] older_r;
  logic [N-1:0]                 alloc_onehot;
  logic [N-1:0]                 done_onehot;
  logic [N-1:0]                 retire_onehot;
  logic [N-1:0]                 oldest;
  logic                         oldest_found;
  logic [N-1:0]                 oldest_onehot;

  always_comb begin
    for (int slot = 0; slot < N; slot++) begin
      alloc_onehot[slot] = i_alloc_valid && (int'(i_alloc_idx) == slot);
      done_onehot[slot]  = i_done_valid && (int'(i_done_idx) == slot);
    end
  end

  // Oldest expired slot: no other expired slot is older
  always_comb begin
    for (int slot = 0; slot < N; slot++) begin
      oldest[slot] = expired_r[slot];
      for (int other = 0; other < N; other++) begin
        if (other != slot && expired_r[other] && older_r[other][slot]) begin
          oldest[slot] = 1'b0;
        end
      end
    end
  end

  nh_find_first #(
      .N(N)
  ) u_oldest (
      .i_vec   (oldest),
      .o_found (oldest_found),
      .o_idx   (o_retire_idx),
      .o_onehot(oldest_onehot)
  );

  assign o_expired = |expired_r;
  assign o_retire_valid = oldest_found && i_retire_enable;
  assign retire_onehot = o_retire_valid ? oldest_onehot : '0;
  assign busy_nxt = (busy_r & ~done_onehot & ~retire_onehot) | alloc_onehot;

  // Slot state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r    <= '0;
      gen_r     <= '0;
      age_r     <= '0;
      expired_r <= '0;
      older_r   <= '0;
    end else begin
      busy_r <= busy_nxt;
      for (int slot = 0; slot < N; slot++) begin
        if (retire_onehot[slot] && !i_retire_keep_gen) begin
          gen_r[slot] <= gen_r[slot] + 1'b1;
        end

        if (alloc_onehot[slot]) begin
          age_r[slot] <= '0;
        end else if (busy_r[slot] && age_r[slot] != '1) begin
          age_r[slot] <= age_r[slot] + 1'b1;
        end

        expired_r[slot] <= busy_nxt[slot] && !alloc_onehot[slot] && (age_r[slot] >= i_limit);

        // A new slot is younger than every other
        if (alloc_onehot[slot]) begin
          older_r[slot] <= '0;
        end else if (i_alloc_valid) begin
          older_r[slot][i_alloc_idx] <= 1'b1;
        end
      end
    end
  end

  assign o_busy = busy_r;
  assign o_gen  = gen_r;

`ifndef SYNTHESIS
  // A simulator may see a clock edge before reset is applied, so the checks
  // start with the first reset edge
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge i_clk) reset_seen <= reset_seen || !i_rst_n;

  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen) i_alloc_valid |-> !busy_r[i_alloc_idx])
  else $error("nh_qmgr_wdog: slot %0d allocated while busy", i_alloc_idx);

  a_done_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen) i_done_valid |-> busy_r[i_done_idx])
  else $error("nh_qmgr_wdog: slot %0d ended while free", i_done_idx);

  a_done_not_retired :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      !(i_done_valid && o_retire_valid && i_done_idx == o_retire_idx))
  else $error("nh_qmgr_wdog: slot %0d ended and retired together", i_done_idx);

  a_oldest_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen) $onehot0(oldest))
  else $error("nh_qmgr_wdog: age order not total");

  a_expired_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen) (expired_r & ~busy_r) == '0)
  else $error("nh_qmgr_wdog: expired slot not busy");
`endif

endmodule
