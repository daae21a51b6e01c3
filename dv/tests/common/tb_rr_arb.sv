// nh_rr_arb against a pointer model of round-robin
module tb_rr_arb #(
    parameter int N = 8,
    parameter int CYCLES = 3000
) (
    input  logic i_clk,
    output logic o_done,
    output int   o_errors
);

  localparam int IDX_W = (N > 1) ? $clog2(N) : 1;

  logic             rst_n;
  logic [    N-1:0] req;
  logic             take;
  logic [    N-1:0] grant;
  logic [IDX_W-1:0] grant_idx;
  logic             any;

  nh_rr_arb #(
      .N(N)
  ) u_dut (
      .i_clk      (i_clk),
      .i_rst_n    (rst_n),
      .i_req      (req),
      .i_take     (take),
      .o_grant    (grant),
      .o_grant_idx(grant_idx),
      .o_any      (any)
  );

  // Search starts at the requester after the last one taken
  int start;

  task automatic fail(string what);
    o_errors++;
    if (o_errors <= 10) $display("ERROR tb_rr_arb N=%0d: %s", N, what);
  endtask

  function automatic int model_grant();
    for (int offset = 0; offset < N; offset++) begin
      if (req[(start+offset)%N]) return (start + offset) % N;
    end
    return -1;
  endfunction

  // Request and take chances in percent per phase. A reset comes before the
  // last phase and returns the search to requester 0.
  localparam int PHASES = 4;
  localparam int REQUEST_PERCENT[PHASES] = '{40, 95, 10, 50};
  localparam int TAKE_PERCENT[PHASES] = '{70, 100, 50, 70};

  initial begin
    o_done = 1'b0;
    o_errors = 0;
    rst_n = 1'b0;
    req = '0;
    take = 1'b0;
    start = 0;
    repeat (2) @(negedge i_clk);
    rst_n = 1'b1;

    for (int phase = 0; phase < PHASES; phase++) begin
      if (phase == PHASES - 1) begin
        @(negedge i_clk);
        req   = '0;
        take  = 1'b0;
        rst_n = 1'b0;
        @(negedge i_clk);
        rst_n = 1'b1;
        start = 0;
      end
      for (int cycle = 0; cycle < ((phase == 0) ? CYCLES : CYCLES / 4); cycle++) begin
        int want;
        @(negedge i_clk);
        for (int index = 0; index < N; index++) begin
          req[index] = tb_common_pkg::chance(REQUEST_PERCENT[phase]);
        end
        take = 1'b0;
        #1;
        want = model_grant();
        if (any != (want >= 0)) fail("any wrong");
        if (want >= 0 && (int'(grant_idx) != want || grant != N'(1) << want)) begin
          fail($sformatf(
               "req %b start %0d: grant %b idx %0d, model %0d", req, start, grant, grant_idx, want
               ));
        end
        if (want >= 0 && tb_common_pkg::chance(TAKE_PERCENT[phase])) begin
          take  = 1'b1;
          start = (want + 1) % N;
        end
      end
    end

    o_done = 1'b1;
  end

endmodule
