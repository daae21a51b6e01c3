// Round-robin arbiter. A mask register holds the requesters after the last
// one served. The lowest masked request wins, or else the lowest request.
// The mask moves only when the grant is taken.
module nh_rr_arb #(
    parameter int N = 4,
    localparam int IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [    N-1:0] i_req,
    input  logic             i_take,
    output logic [    N-1:0] o_grant,
    output logic [IDX_W-1:0] o_grant_idx,
    output logic             o_any
);

  logic [    N-1:0] mask_r;
  logic [    N-1:0] mask_nxt;
  logic             upper_found;
  logic [IDX_W-1:0] upper_idx;
  logic [    N-1:0] upper_onehot;
  logic [IDX_W-1:0] lower_idx;
  logic [    N-1:0] lower_onehot;

  // Search above the last grant, and from the bottom for the wrap
  nh_find_first #(
      .N(N)
  ) u_upper (
      .i_vec   (i_req & mask_r),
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

  assign o_grant = upper_found ? upper_onehot : lower_onehot;
  assign o_grant_idx = upper_found ? upper_idx : lower_idx;

  // Mask moves past the taken grant
  always_comb begin
    mask_nxt = mask_r;
    if (i_take && o_any) begin
      for (int index = 0; index < N; index++) begin
        mask_nxt[index] = index > int'(o_grant_idx);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mask_r <= '1;
    end else begin
      mask_r <= mask_nxt;
    end
  end

`ifndef SYNTHESIS
  a_take_needs_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> o_any)
  else $error("nh_rr_arb: take without a request");

  a_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      o_grant
  ) && (o_grant & ~i_req) == '0 && (o_any == (o_grant != '0)))
  else $error("nh_rr_arb: grant not one-hot among the requests");

  a_grant_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_any |-> o_grant[o_grant_idx])
  else $error("nh_rr_arb: grant index disagrees with the grant");
`endif

endmodule
