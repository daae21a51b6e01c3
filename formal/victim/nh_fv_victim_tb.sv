// Random masks, tags and ages for the nh_cache_victim harness. Most sets are
// full and half the age words are total orders, so the oldest-way check runs
// often.
module nh_fv_victim_tb;
  import nh_pkg::*;
  import nh_fv_lru_pkg::*;

  localparam int CYCLES = 20000;

  logic                  clk = 1'b1;
  int                    cycle = 0;
  int                    empty_picks = 0;
  int                    oldest_picks = 0;
  int                    no_candidates = 0;
  logic [CACHE_WAYS-1:0] allowed;
  logic [CACHE_WAYS-1:0] valid;
  logic [CACHE_WAYS-1:0] filling;
  logic [     LRU_W-1:0] ages;

  always #1 clk = !clk;

  nh_fv_victim u_fv (
      .i_clk    (clk),
      .i_allowed(allowed),
      .i_valid  (valid),
      .i_filling(filling),
      .i_ages   (ages)
  );

  always @(negedge clk) begin
    int mask_kind;
    int share;
    int shift;
    cycle <= cycle + 1;

    // Masks as CACHE_WAYS holds them: all ways, a contiguous share or any
    mask_kind = $urandom_range(0, 3);
    share = $urandom_range(1, CACHE_WAYS);
    shift = $urandom_range(0, CACHE_WAYS - 1);
    unique case (mask_kind)
      0: allowed <= '1;
      1: allowed <= CACHE_WAYS'(((1 << share) - 1) << shift);
      2: allowed <= CACHE_WAYS'($urandom);
      default: allowed <= '0;
    endcase

    valid <= ($urandom_range(0, 3) == 0) ? CACHE_WAYS'($urandom) : '1;
    for (int index = 0; index < CACHE_WAYS; index++) begin
      filling[index] <= $urandom_range(0, 7) == 0;
    end

    if ($urandom_range(0, 1) == 0) begin
      ages <= LRU_W'($urandom);
    end else begin
      ages <= random_order();
    end
  end

  always @(posedge clk) begin
    if (u_fv.candidates == '0) begin
      no_candidates <= no_candidates + 1;
    end else if (u_fv.empty_ways != '0) begin
      empty_picks <= empty_picks + 1;
    end else if (u_fv.found && u_fv.ordered) begin
      oldest_picks <= oldest_picks + 1;
    end
  end

  final begin
    if (empty_picks == 0 || oldest_picks == 0 || no_candidates == 0) begin
      $error("nh_fv_victim_tb: a case never came (%0d empty, %0d oldest, %0d none)", empty_picks,
             oldest_picks, no_candidates);
    end else begin
      $display("nh_fv_victim_tb: finished %0d cycles, %0d empty, %0d oldest, %0d none", CYCLES,
               empty_picks, oldest_picks, no_candidates);
    end
  end

  initial begin
    wait (cycle == CYCLES);
    $finish;
  end

endmodule
