// nh_wrr_arb against a model of weighted runs with a round-robin hand-over
module tb_wrr_arb #(
    parameter int N = 8,
    parameter int WEIGHT_W = 8,
    // Weights are drawn from 0 to this
    parameter int WEIGHT_MAX = 4,
    parameter int CYCLES = 4000
) (
    input  logic i_clk,
    output logic o_done,
    output int   o_errors
);

  localparam int IDX_W = (N > 1) ? $clog2(N) : 1;

  logic                           rst_n;
  logic [    N-1:0]               req;
  logic [    N-1:0][WEIGHT_W-1:0] weight;
  logic                           take;
  logic [    N-1:0]               grant;
  logic [IDX_W-1:0]               grant_idx;
  logic                           any;

  nh_wrr_arb #(
      .N       (N),
      .WEIGHT_W(WEIGHT_W)
  ) u_dut (
      .i_clk      (i_clk),
      .i_rst_n    (rst_n),
      .i_req      (req),
      .i_weight   (weight),
      .i_take     (take),
      .o_grant    (grant),
      .o_grant_idx(grant_idx),
      .o_any      (any)
  );

  // Owner of the current run and the takes it has had
  int owner;
  int run;
  int longest_run[N];

  task automatic fail(string what);
    o_errors++;
    if (o_errors <= 10) $display("ERROR tb_wrr_arb N=%0d: %s", N, what);
  endtask

  function automatic int allowed(int index);
    return (weight[index] == 0) ? 1 : int'(weight[index]);
  endfunction

  function automatic int model_grant();
    if (run > 0 && req[owner] && run < allowed(owner)) return owner;
    for (int offset = 1; offset <= N; offset++) begin
      if (req[(owner+offset)%N]) return (owner + offset) % N;
    end
    return -1;
  endfunction

  // Phases 0 to 7 draw new weights at their start, as a register write
  // would, and alternate light and heavy requests. Phase 8 keeps every
  // requester busy, so each run must reach its full weight. Phase 9 follows
  // a reset under traffic.
  localparam int PHASES = 10;
  localparam int BUSY = 8;

  initial begin
    o_done = 1'b0;
    o_errors = 0;
    rst_n = 1'b0;
    req = '0;
    take = 1'b0;
    weight = '0;
    owner = N - 1;
    run = 0;
    repeat (2) @(negedge i_clk);
    rst_n = 1'b1;

    for (int phase = 0; phase < PHASES; phase++) begin
      int request_percent;
      int take_percent;
      int cycles;
      @(negedge i_clk);
      req  = '0;
      take = 1'b0;
      if (phase < BUSY) begin
        for (int index = 0; index < N; index++) begin
          weight[index] = WEIGHT_W'($urandom_range(WEIGHT_MAX));
        end
      end
      if (phase == BUSY) begin
        for (int index = 0; index < N; index++) longest_run[index] = 0;
      end
      if (phase == BUSY + 1) begin
        rst_n = 1'b0;
        @(negedge i_clk);
        rst_n = 1'b1;
        owner = N - 1;
        run   = 0;
      end
      request_percent = (phase == BUSY) ? 100 : (phase % 2 == 1) ? 90 : 50;
      take_percent = (phase == BUSY) ? 100 : 80;
      cycles = (phase == BUSY) ? 200 : CYCLES / 8;

      for (int cycle = 0; cycle < cycles; cycle++) begin
        int want;
        @(negedge i_clk);
        for (int index = 0; index < N; index++) req[index] = tb_common_pkg::chance(request_percent);
        take = 1'b0;
        #1;
        want = model_grant();
        if (any != (want >= 0)) fail("any wrong");
        if (want >= 0 && (int'(grant_idx) != want || grant != N'(1) << want)) begin
          fail(
              $sformatf(
              "req %b owner %0d run %0d: grant idx %0d, model %0d", req, owner, run, grant_idx, want
              ));
        end
        if (want >= 0 && tb_common_pkg::chance(take_percent)) begin
          take  = 1'b1;
          run   = (want == owner && run > 0 && run < allowed(owner) && req[owner]) ? run + 1 : 1;
          owner = want;
          if (run > longest_run[want]) longest_run[want] = run;
          if (run > allowed(want)) fail($sformatf("requester %0d ran %0d takes", want, run));
        end
      end

      if (phase == BUSY) begin
        for (int index = 0; index < N; index++) begin
          if (longest_run[index] != allowed(index)) begin
            fail(
                $sformatf(
                "requester %0d weight %0d longest run %0d", index, weight[index], longest_run[index]
                ));
          end
        end
      end
    end

    o_done = 1'b1;
  end

endmodule
