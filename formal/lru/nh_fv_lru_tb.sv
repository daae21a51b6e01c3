// Random age words and touches for the lru_touch harness. Half the words are
// built as total orders from a random permutation, so the kept-order check
// is taken often.
module nh_fv_lru_tb;
  import nh_pkg::*;
  import nh_fv_lru_pkg::*;

  localparam int CYCLES = 20000;

  logic             clk = 1'b1;
  int               cycle = 0;
  int               ordered_touches = 0;
  logic [LRU_W-1:0] ages;
  logic [WAY_W-1:0] way;

  always #1 clk = !clk;

  nh_fv_lru u_fv (
      .i_clk (clk),
      .i_ages(ages),
      .i_way (way)
  );

  // Any age word, or half the time a strict order
  always @(negedge clk) begin
    cycle <= cycle + 1;
    way   <= WAY_W'($urandom);
    if ($urandom_range(0, 1) == 0) begin
      ages <= LRU_W'($urandom);
    end else begin
      ages <= random_order();
    end
  end

  always @(posedge clk) begin
    if (u_fv.ordered_before) begin
      ordered_touches <= ordered_touches + 1;
    end
  end

  final begin
    if (ordered_touches == 0) begin
      $error("nh_fv_lru_tb: no touch of an ordered word");
    end else begin
      $display("nh_fv_lru_tb: finished %0d cycles, %0d touches of ordered words", CYCLES,
               ordered_touches);
    end
  end

  initial begin
    wait (cycle == CYCLES);
    $finish;
  end

endmodule
