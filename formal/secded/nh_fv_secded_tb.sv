// Random words and flips for the SECDED harness at the three widths it proves
module nh_fv_secded_tb;
  import nh_secded_pkg::*;

  localparam int CYCLES = 20000;

  logic clk = 1'b1;
  int   cycle = 0;

  always #1 clk = !clk;

  always @(negedge clk) begin
    cycle <= cycle + 1;
  end

  for (genvar size = 0; size < 3; size++) begin : g_size
    localparam int DATA_W = (size == 0) ? 64 : (size == 1) ? 110 : 512;
    localparam int GRANULE_W = (size == 2) ? 64 : DATA_W;
    localparam int CODE_W = DATA_W + nh_secded_wide_check_w(DATA_W, GRANULE_W);
    localparam int POS_W = $clog2(CODE_W);

    logic [DATA_W-1:0] data;
    logic [       1:0] flips;
    logic [ POS_W-1:0] first;
    logic [ POS_W-1:0] second;
    int                doubles = 0;

    nh_fv_secded #(
        .DATA_W   (DATA_W),
        .GRANULE_W(GRANULE_W)
    ) u_fv (
        .i_clk   (clk),
        .i_data  (data),
        .i_flips (flips),
        .i_first (first),
        .i_second(second)
    );

    // Two flips often land in one granule when the second is near the first
    always @(negedge clk) begin
      int position;
      for (int word = 0; word < (DATA_W + 31) / 32; word++) begin
        data[word*32+:32] <= $urandom;
      end
      flips <= 2'($urandom_range(0, 2));
      position = $urandom_range(0, CODE_W - 1);
      first <= POS_W'(position);
      if ($urandom_range(0, 1) == 0) begin
        second <= POS_W'((position + $urandom_range(1, 7)) % CODE_W);
      end else begin
        second <= POS_W'((position + $urandom_range(1, CODE_W - 1)) % CODE_W);
      end
    end

    always @(posedge clk) begin
      if (flips == 2'd2 && u_fv.same_granule) begin
        doubles <= doubles + 1;
      end
    end
  end

  final begin
    if (g_size[0].doubles == 0 || g_size[1].doubles == 0 || g_size[2].doubles == 0) begin
      $error("nh_fv_secded_tb: a width never saw a double error");
    end else begin
      $display("nh_fv_secded_tb: finished %0d cycles, %0d double errors at 512 bits", CYCLES,
               g_size[2].doubles);
    end
  end

  initial begin
    wait (cycle == CYCLES);
    $finish;
  end

endmodule
