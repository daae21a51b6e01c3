// Random stimulus for the nh_fifo harness at depths 2 to 5, so its concurrent
// assertions run in simulation
module nh_fv_fifo_tb;

  localparam int CYCLES = 20000;
  // The interface asks for a reset of at least 16 cycles
  localparam int RESET_CYCLES = 16;
  localparam int WIDTH = 4;
  localparam int FIRST_DEPTH = 2;
  localparam int LAST_DEPTH = 5;

  logic clk = 1'b1;
  logic rst_n = 1'b0;
  int   cycle = 0;
  int   reset_left = RESET_CYCLES;
  int   push_chance = 50;
  int   pop_chance = 50;

  always #1 clk = !clk;

  // Inputs change on the falling edge, so a reset pulse is seen alike by the
  // design and by each assertion's disable condition
  always @(negedge clk) begin
    cycle <= cycle + 1;
    if (cycle % 500 == 0) begin
      push_chance <= $urandom_range(5, 95);
      pop_chance  <= $urandom_range(5, 95);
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

  for (genvar depth = FIRST_DEPTH; depth <= LAST_DEPTH; depth++) begin : g_depth
    logic             push_valid;
    logic [WIDTH-1:0] push_data;
    logic             pop_ready;
    logic             mark;
    int               tagged_out = 0;

    nh_fv_fifo #(
        .WIDTH(WIDTH),
        .DEPTH(depth)
    ) u_fv (
        .i_clk       (clk),
        .i_rst_n     (rst_n),
        .i_push_valid(push_valid),
        .i_push_data (push_data),
        .i_pop_ready (pop_ready),
        .i_mark      (mark)
    );

    always @(negedge clk) begin
      push_valid <= $urandom_range(0, 99) < push_chance;
      push_data  <= WIDTH'($urandom);
      pop_ready  <= $urandom_range(0, 99) < pop_chance;
      mark       <= $urandom_range(0, 9) == 0;
    end

    always @(posedge clk) begin
      if (rst_n && u_fv.tag_pop) begin
        tagged_out <= tagged_out + 1;
      end
    end
  end

  // Every depth must have sent tagged words through, or the checks ran idle
  final begin
    int idle;
    idle = 0;
    if (g_depth[2].tagged_out == 0) idle++;
    if (g_depth[3].tagged_out == 0) idle++;
    if (g_depth[4].tagged_out == 0) idle++;
    if (g_depth[5].tagged_out == 0) idle++;
    if (idle != 0) begin
      $error("nh_fv_fifo_tb: %0d depths saw no tagged word leave", idle);
    end else begin
      $display("nh_fv_fifo_tb: finished %0d cycles, %0d tagged words at depth 3", CYCLES,
               g_depth[3].tagged_out);
    end
  end

  initial begin
    wait (cycle == CYCLES + RESET_CYCLES);
    $finish;
  end

endmodule
