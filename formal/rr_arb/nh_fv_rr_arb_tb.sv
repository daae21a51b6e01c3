// Random stimulus for the nh_rr_arb harness at 2, 3, 4 and 8 requesters. A
// request holds until it is served, and takes come at a varying rate.
module nh_fv_rr_arb_tb;

  localparam int CYCLES = 20000;
  // The interface asks for a reset of at least 16 cycles
  localparam int RESET_CYCLES = 16;

  logic clk = 1'b1;
  logic rst_n = 1'b0;
  int   cycle = 0;
  int   reset_left = RESET_CYCLES;
  int   req_chance = 50;
  int   take_chance = 70;

  always #1 clk = !clk;

  // Inputs change on the falling edge, so a reset pulse is seen alike by the
  // design and by each assertion's disable condition
  always @(negedge clk) begin
    cycle <= cycle + 1;
    if (cycle % 500 == 0) begin
      req_chance  <= $urandom_range(5, 95);
      take_chance <= $urandom_range(20, 100);
    end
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

  for (genvar size = 0; size < 4; size++) begin : g_size
    localparam int N = (size == 3) ? 8 : size + 2;

    logic [N-1:0] req;
    logic         take;
    logic         take_roll;
    int           long_waits = 0;

    nh_fv_rr_arb #(
        .N(N)
    ) u_fv (
        .i_clk  (clk),
        .i_rst_n(rst_n),
        .i_req  (req),
        .i_take (take)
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
    end

    assign take = u_fv.any && take_roll;

    always @(posedge clk) begin
      if (rst_n && u_fv.passed_over != '0 && int'(u_fv.others_r[0]) == N - 2) begin
        long_waits <= long_waits + 1;
      end
    end
  end

  final begin
    if (g_size[0].long_waits == 0 || g_size[1].long_waits == 0 || g_size[2].long_waits == 0
        || g_size[3].long_waits == 0) begin
      $error("nh_fv_rr_arb_tb: a size never reached its longest wait");
    end else begin
      $display("nh_fv_rr_arb_tb: finished %0d cycles, %0d longest waits at 8 requesters", CYCLES,
               g_size[3].long_waits);
    end
  end

  initial begin
    wait (cycle == CYCLES + RESET_CYCLES);
    $finish;
  end

endmodule
