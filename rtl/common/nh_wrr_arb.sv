// Weighted round-robin arbiter at job granularity. The requester that took the
// last grant keeps it for up to its weight in consecutive takes while it still
// requests. Then the grant moves round-robin to the next requester. A weight
// of zero counts as one.
module nh_wrr_arb #(
    parameter int N = 8,
    parameter int WEIGHT_W = 8,
    localparam int IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic [    N-1:0]               i_req,
    input  logic [    N-1:0][WEIGHT_W-1:0] i_weight,
    input  logic                           i_take,
    output logic [    N-1:0]               o_grant,
    output logic [IDX_W-1:0]               o_grant_idx,
    output logic                           o_any
);

  // Owner of the current run and the takes it has used (zero when there is no run)
  logic [   IDX_W-1:0] owner_r;
  logic [   IDX_W-1:0] owner_nxt;
  logic [WEIGHT_W-1:0] used_r;
  logic [WEIGHT_W-1:0] used_nxt;
  logic [WEIGHT_W-1:0] owner_weight;
  logic                keep;
  logic [       N-1:0] mask;
  logic [       N-1:0] owner_onehot;
  logic                upper_found;
  logic [   IDX_W-1:0] upper_idx;
  logic [       N-1:0] upper_onehot;
  logic [   IDX_W-1:0] lower_idx;
  logic [       N-1:0] lower_onehot;

  always_comb begin
    for (int index = 0; index < N; index++) begin
      owner_onehot[index] = int'(owner_r) == index;
      mask[index] = index > int'(owner_r);
    end
  end

  // Keep the owner while it requests and has takes left
  assign owner_weight = (i_weight[owner_r] == '0) ? WEIGHT_W'(1) : i_weight[owner_r];
  assign keep = (used_r != '0) && |(i_req & owner_onehot) && (used_r < owner_weight);

  // Otherwise the next requester after the owner, wrapping
  nh_find_first #(
      .N(N)
  ) u_upper (
      .i_vec   (i_req & mask),
      .o_found (upper_found),
      .o_idx   (upper_idx),
      .o_onehot(upper_onehot)
  );

  nh_find_first #(
      .N(N)
  ) u_lower (
      .i_vec   (i_req),
      .o_found (o_any),
      .o_idx   (lower_idx),
      .o_onehot(lower_onehot)
  );

  always_comb begin
    if (keep) begin
      o_grant = owner_onehot;
      o_grant_idx = owner_r;
    end else if (upper_found) begin
      o_grant = upper_onehot;
      o_grant_idx = upper_idx;
    end else begin
      o_grant = lower_onehot;
      o_grant_idx = lower_idx;
    end
  end

  // Run bookkeeping
  always_comb begin
    owner_nxt = owner_r;
    used_nxt  = used_r;
    if (i_take && o_any) begin
      owner_nxt = o_grant_idx;
      used_nxt  = keep ? used_r + 1'b1 : WEIGHT_W'(1);
    end
  end

  // The owner starts at the top, so the first search begins at requester 0
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owner_r <= IDX_W'(N - 1);
      used_r  <= '0;
    end else begin
      owner_r <= owner_nxt;
      used_r  <= used_nxt;
    end
  end

`ifndef SYNTHESIS
  a_take_needs_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> o_any)
  else $error("nh_wrr_arb: take without a request");

  a_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      o_grant
  ) && (o_grant & ~i_req) == '0 && (o_any == (o_grant != '0)))
  else $error("nh_wrr_arb: grant not one-hot among the requests");

  a_grant_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_any |-> o_grant[o_grant_idx])
  else $error("nh_wrr_arb: grant index disagrees with the grant");

  a_owner_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(owner_r) < N)
  else $error("nh_wrr_arb: owner %0d out of range", owner_r);
`endif

endmodule
