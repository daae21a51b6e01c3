// Age-matrix order for the cache proofs, worked out from the matrix bits
package nh_fv_lru_pkg;
  import nh_pkg::*;

  // Bit of the pair (first, second), first < second, in row order
  function automatic int age_bit(int first, int second);
    return first * CACHE_WAYS - first * (first + 1) / 2 + second - first - 1;
  endfunction

  // Way a was used before way b. The bit of a pair is set when the lower way
  // was used after the higher one.
  function automatic logic age_older(input logic [LRU_W-1:0] ages, int a, int b);
    if (a == b) begin
      return 1'b0;
    end
    if (a < b) begin
      return !ages[age_bit(a, b)];
    end
    return ages[age_bit(b, a)];
  endfunction

  // Each pair has exactly one older way by construction, so the word is a
  // strict total order when the relation is transitive
  function automatic logic age_ordered(input logic [LRU_W-1:0] ages);
    logic ordered;
    logic first_older;
    logic second_older;
    logic outer_older;
    ordered = 1'b1;
    for (int a = 0; a < CACHE_WAYS; a++) begin
      for (int b = 0; b < CACHE_WAYS; b++) begin
        for (int c = 0; c < CACHE_WAYS; c++) begin
          first_older  = age_older(ages, a, b);
          second_older = age_older(ages, b, c);
          outer_older  = age_older(ages, a, c);
          if (a != b && b != c && a != c && first_older && second_older && !outer_older) begin
            ordered = 1'b0;
          end
        end
      end
    end
    return ordered;
  endfunction

`ifndef FORMAL
  // A random strict total order, from a random permutation of recency ranks,
  // for the simulation benches
  function automatic logic [LRU_W-1:0] random_order();
    logic [LRU_W-1:0] word;
    int rank[CACHE_WAYS];
    for (int index = 0; index < CACHE_WAYS; index++) begin
      rank[index] = index;
    end
    for (int index = CACHE_WAYS - 1; index > 0; index--) begin
      int other;
      int held;
      other = $urandom_range(0, index);
      held = rank[index];
      rank[index] = rank[other];
      rank[other] = held;
    end
    for (int first = 0; first < CACHE_WAYS; first++) begin
      for (int second = first + 1; second < CACHE_WAYS; second++) begin
        word[age_bit(first, second)] = rank[first] > rank[second];
      end
    end
    return word;
  endfunction
`endif

endpackage
