// Random stimulus for the nh_wrr_arb harness at 2, 3 and 4 requesters with
// two-bit weights. A request holds until it is served, takes come at a varying
// rate, and the weights change now and then.
module nh_fv_wrr_arb_tb;

  localparam int CYCLES = 20000;
  // The interface asks for a reset of at least 16 cycles
  localparam int RESET_CYCLES = 16;
  localparam int WEIGHT_W = 2;

  logic clk = 1'b1;
  logic rst_n = 1'b0;
  int   cycle = 0;
  int   reset_left = RESET_CYCLES;
  int   req_chance = 50;
  int   take_chance = 70;
  logic weight_change = 1'b0;

  always #1 clk = !clk;

  // Inputs change on the falling edge, so a reset pulse is seen alike by the
  // design and by each assertion's disable condition
  always @(negedge clk) begin
    cycle <= cycle + 1;
    if (cycle % 500 == 0) begin
      req_chance  <= $urandom_range(5, 95);
      take_chance <= $urandom_range(20, 100);
    end
    weight_change <= $urandom_range(0, 999) == 0;
    if (reset_left != 0) begin
      reset_left <= reset_left - 1;
      rst_n <= 1'b0;
    end else if ($urandom_range(0, 2999) == 0 || cycle >= CYCLES) begin
      reset_left <= RESET_CYCLES - 1;
      rst_n <= 1'b0;
    end else begin
      rst_n <= 1'b1;
    end
  end

  for (genvar size = 0; size < 3; size++) begin : g_size
    localparam int N = size + 2;

    logic [N-1:0]               req;
    logic [N-1:0][WEIGHT_W-1:0] weight;
    logic                       take;
    logic                       take_roll;
    int                         long_waits = 0;
    int                         long_turns = 0;

    nh_fv_wrr_arb #(
        .N       (N),
        .WEIGHT_W(WEIGHT_W)
    ) u_fv (
        .i_clk   (clk),
        .i_rst_n (rst_n),
        .i_req   (req),
        .i_weight(weight),
        .i_take  (take)
    );

    // A served request may drop, a waiting one holds
    always @(negedge clk) begin
      logic [N-1:0] next;
      if (!rst_n) begin
        next = '0;
      end else begin
        next = req & ~u_fv.served_r;
        for (int index = 0; index < N; index++) begin
          if (!next[index] && $urandom_range(0, 99) < req_chance) begin
            next[index] = 1'b1;
          end
        end
      end
      req <= next;
      take_roll <= $urandom_range(0, 99) < take_chance;
      if (cycle < RESET_CYCLES || weight_change) begin
        for (int index = 0; index < N; index++) begin
          weight[index] <= WEIGHT_W'($urandom);
        end
      end
    end

    assign take = u_fv.any && take_roll;

    always @(posedge clk) begin
      if (rst_n && u_fv.passed_over[0] && int'(u_fv.others_r[0]) >= N - 1) begin
        long_waits <= long_waits + 1;
      end
      if (rst_n && u_fv.i_take && u_fv.others_waiting && u_fv.grant_idx == u_fv.turn_idx_r
          && int'(u_fv.turn_len_r) == (1 << WEIGHT_W) - 2) begin
        long_turns <= long_turns + 1;
      end
    end
  end

  final begin
    if (g_size[0].long_waits == 0 || g_size[1].long_waits == 0 || g_size[2].long_waits == 0
        || g_size[2].long_turns == 0) begin
      $error("nh_fv_wrr_arb_tb: a size never reached a long wait or a long turn");
    end else begin
      $display("nh_fv_wrr_arb_tb: finished %0d cycles, %0d long waits and %0d long turns at 4",
               CYCLES, g_size[2].long_waits, g_size[2].long_turns);
    end
  end

  initial begin
    wait (cycle == CYCLES + RESET_CYCLES);
    $finish;
  end

endmodule
