// Random vectors of varying density for the nh_find_first2 harness at 5, 8,
// 16 and 256 bits
module nh_fv_find_first2_tb;

  localparam int CYCLES = 20000;

  logic clk = 1'b1;
  int   cycle = 0;
  int   density = 50;

  always #1 clk = !clk;

  always @(negedge clk) begin
    cycle <= cycle + 1;
    if (cycle % 100 == 0) begin
      density <= $urandom_range(0, 30) == 0 ? 0 : $urandom_range(1, 60);
    end
  end

  for (genvar size = 0; size < 4; size++) begin : g_size
    localparam int N = (size == 0) ? 5 : (size == 1) ? 8 : (size == 2) ? 16 : 256;

    logic [N-1:0] vec;
    int           seconds = 0;

    nh_fv_find_first2 #(
        .N(N)
    ) u_fv (
        .i_clk(clk),
        .i_vec(vec)
    );

    // Sparse vectors need few set bits, so a density is a chance per bit
    // scaled down for the wide vector
    always @(negedge clk) begin
      for (int index = 0; index < N; index++) begin
        vec[index] <= $urandom_range(0, 99 * (N / 8 + 1)) < density;
      end
    end

    always @(posedge clk) begin
      if (u_fv.second_found) begin
        seconds <= seconds + 1;
      end
    end
  end

  final begin
    if (g_size[0].seconds == 0 || g_size[1].seconds == 0 || g_size[2].seconds == 0
        || g_size[3].seconds == 0) begin
      $error("nh_fv_find_first2_tb: a size never found two bits");
    end else begin
      $display("nh_fv_find_first2_tb: finished %0d cycles, %0d pairs at 256 bits", CYCLES,
               g_size[3].seconds);
    end
  end

  initial begin
    wait (cycle == CYCLES);
    $finish;
  end

endmodule
