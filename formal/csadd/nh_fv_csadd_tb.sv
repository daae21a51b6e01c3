// Random operands for the carry-select adder harness at the sizes it proves
module nh_fv_csadd_tb;

  localparam int CYCLES = 20000;
  localparam int SIZES = 4;

  logic clk = 1'b1;
  int   cycle = 0;

  always #1 clk = !clk;

  always @(negedge clk) begin
    cycle <= cycle + 1;
  end

  for (genvar size = 0; size < SIZES; size++) begin : g_size
    localparam int WIDTH = (size == 0) ? 3 : (size == 1) ? 8 : (size == 2) ? 62 : 78;
    localparam int LOW_W = (size == 0) ? 1 : (size == 1) ? 3 : (size == 2) ? 19 : 27;
    localparam int MID_W = (size == 0) ? 1 : (size == 1) ? 2 : (size == 2) ? 16 : 24;
    localparam int HIGH_LSB = LOW_W + MID_W;
    localparam int WORDS = (WIDTH + 31) / 32;

    logic [WIDTH-1:0] a;
    logic [WIDTH-1:0] b;
    logic             carry_in;
    int               mid_ripples = 0;
    int               high_ripples = 0;
    int               full_ripples = 0;
    int               all_ones = 0;
    int               carries_out = 0;

    nh_fv_csadd #(
        .WIDTH(WIDTH),
        .LOW_W(LOW_W),
        .MID_W(MID_W)
    ) u_fv (
        .i_clk  (clk),
        .i_a    (a),
        .i_b    (b),
        .i_carry(carry_in)
    );

    function automatic logic [WIDTH-1:0] random_word();
      logic [WORDS*32-1:0] bits;
      for (int word = 0; word < WORDS; word++) begin
        bits[word*32+:32] = $urandom;
      end
      return bits[WIDTH-1:0];
    endfunction

    // Operand patterns
    //
    // Random operands almost never carry across a whole block, so half the
    // cycles use b = ~a, which propagates in every bit, most of them with one
    // bit turned into a generate or a kill at a random place.
    always @(negedge clk) begin
      logic [WIDTH-1:0] next_a;
      logic [WIDTH-1:0] next_b;
      int               pattern;
      int               place;

      next_a  = random_word();
      next_b  = random_word();
      pattern = $urandom_range(0, 5);
      place   = $urandom_range(0, WIDTH - 1);
      case (pattern)
        0: ;
        1: next_b = ~next_a;
        2: begin
          next_a = '1;
          next_b = $urandom_range(0, 1) == 0 ? '1 : next_b;
        end
        3: begin
          next_b = ~next_a;
          next_a[place] = 1'b1;
          next_b[place] = 1'b1;
        end
        4: begin
          next_b = ~next_a;
          next_a[place] = 1'b0;
          next_b[place] = 1'b0;
        end
        default: begin
          next_a = next_a >> place;
          next_b = $urandom_range(0, 1) == 0 ? '0 : next_b >> place;
        end
      endcase
      a <= next_a;
      b <= next_b;
      carry_in <= 1'($urandom_range(0, 1));
    end

    // Carries across the block edges
    logic [   WIDTH:0] total;
    logic [   LOW_W:0] low_total;
    logic [HIGH_LSB:0] below_high;
    logic              mid_propagate;
    logic              high_propagate;

    always_comb begin
      total = {1'b0, a} + {1'b0, b} + (WIDTH + 1)'(carry_in);
      low_total = {1'b0, a[LOW_W-1:0]} + {1'b0, b[LOW_W-1:0]} + (LOW_W + 1)'(carry_in);
      below_high = {1'b0, a[HIGH_LSB-1:0]} + {1'b0, b[HIGH_LSB-1:0]} + (HIGH_LSB + 1)'(carry_in);
      mid_propagate = (a[HIGH_LSB-1:LOW_W] ^ b[HIGH_LSB-1:LOW_W]) == '1;
      high_propagate = (a[WIDTH-1:HIGH_LSB] ^ b[WIDTH-1:HIGH_LSB]) == '1;
    end

    always @(posedge clk) begin
      if (low_total[LOW_W] && mid_propagate) begin
        mid_ripples <= mid_ripples + 1;
      end
      if (below_high[HIGH_LSB] && high_propagate) begin
        high_ripples <= high_ripples + 1;
      end
      if (carry_in && (a ^ b) == '1) begin
        full_ripples <= full_ripples + 1;
      end
      if (carry_in && a == '1 && b == '1) begin
        all_ones <= all_ones + 1;
      end
      if (total[WIDTH]) begin
        carries_out <= carries_out + 1;
      end
    end

    logic exercised;

    assign exercised = mid_ripples > 0 && high_ripples > 0 && full_ripples > 0 && all_ones > 0
        && carries_out > 0;
  end

  final begin
    if (!g_size[0].exercised || !g_size[1].exercised || !g_size[2].exercised
        || !g_size[3].exercised) begin
      $error("nh_fv_csadd_tb: a size never carried across every block");
    end else begin
      $display("nh_fv_csadd_tb: finished %0d cycles, %0d full ripples at 78 bits", CYCLES,
               g_size[3].full_ripples);
    end
  end

  initial begin
    wait (cycle == CYCLES);
    $finish;
  end

endmodule
