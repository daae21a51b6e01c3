// Formal harness for nh_rr_arb: one-hot grant among the requests, and a
// requester that holds its request is served before N takes by others
module nh_fv_rr_arb #(
    parameter  int N     = 4,
    localparam int IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input logic         i_clk,
    input logic         i_rst_n,
    input logic [N-1:0] i_req,
    input logic         i_take
);

  localparam int WAIT_W = $clog2(N + 1);

  logic [    N-1:0] grant;
  logic [IDX_W-1:0] grant_idx;
  logic             any;

  nh_rr_arb #(
      .N(N)
  ) u_dut (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (i_req),
      .i_take     (i_take),
      .o_grant    (grant),
      .o_grant_idx(grant_idx),
      .o_any      (any)
  );

  // Takes by others while each requester waits
  logic [N-1:0][WAIT_W-1:0] others_r;
  logic [N-1:0]             served;
  logic [N-1:0]             passed_over;

  always_comb begin
    for (int index = 0; index < N; index++) begin
      served[index] = grant[index] && i_take;
      passed_over[index] = i_req[index] && i_take && !grant[index];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      others_r <= '0;
    end else begin
      for (int index = 0; index < N; index++) begin
        if (served[index] || !i_req[index]) begin
          others_r[index] <= '0;
        end else if (passed_over[index] && others_r[index] != '1) begin
          others_r[index] <= others_r[index] + 1'b1;
        end
      end
    end
  end

  // Request and take as they stood in the last cycle
  logic [N-1:0] req_r;
  logic [N-1:0] served_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_r    <= '0;
      served_r <= '0;
    end else begin
      req_r    <= i_req;
      served_r <= served;
    end
  end

`ifdef FORMAL
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  // Interface contract: a request holds until it is served, and a take needs a grant
  always_comb begin
    if (first_r) begin
      m_reset_first : assume (!i_rst_n);
    end
    if (i_rst_n) begin
      m_take : assume (!i_take || any);
      m_hold : assume ((req_r & ~served_r & ~i_req) == '0);
    end
  end

  always_comb begin
    if (i_rst_n) begin
      a_onehot :
      assert ((grant & (grant - 1'b1)) == '0 && (grant & ~i_req) == '0 && any == (i_req != '0)
          && (!any || grant[grant_idx]));
    end
  end

  for (genvar index = 0; index < N; index++) begin : g_requester
    always_comb begin
      if (i_rst_n && passed_over[index]) begin
        a_progress : assert (int'(others_r[index]) < N - 1);
      end
    end
  end

  always_comb begin
    c_wait_longest : cover (i_rst_n && passed_over[0] && int'(others_r[0]) == N - 2);
  end
`else
  m_take :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> any)
  else $error("nh_fv_rr_arb: take without a grant");

  a_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      grant
  ) && (grant & ~i_req) == '0 && any == (i_req != '0))
  else $error("nh_fv_rr_arb: grant %b for requests %b", grant, i_req);

  a_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) any |-> grant[grant_idx])
  else $error("nh_fv_rr_arb: grant index %0d outside grant %b", grant_idx, grant);

  for (genvar index = 0; index < N; index++) begin : g_requester
    m_hold :
    assume property (@(posedge i_clk) disable iff (!i_rst_n)
        i_req[index] && !served[index] |=> i_req[index])
    else $error("nh_fv_rr_arb: request %0d dropped before it was served", index);

    a_progress :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_req[index] |-> not (!served[index] throughout i_take [-> N]))
    else $error("nh_fv_rr_arb: requester %0d passed over %0d times", index, N);
  end
`endif

endmodule
