// Formal harness for nh_cache_victim against the victim rule of the row cache
// partitions, for every mask, valid, filling and age word
module nh_fv_victim
  import nh_pkg::*;
  import nh_fv_lru_pkg::*;
(
    input logic                  i_clk,
    input logic [CACHE_WAYS-1:0] i_allowed,
    input logic [CACHE_WAYS-1:0] i_valid,
    input logic [CACHE_WAYS-1:0] i_filling,
    input logic [     LRU_W-1:0] i_ages
);

  logic                  found;
  logic [     WAY_W-1:0] way;
  logic [CACHE_WAYS-1:0] onehot;

  nh_cache_victim u_dut (
      .i_allowed(i_allowed),
      .i_valid  (i_valid),
      .i_filling(i_filling),
      .i_ages   (i_ages),
      .o_found  (found),
      .o_way    (way),
      .o_onehot (onehot)
  );

  // Candidates
  logic [CACHE_WAYS-1:0] candidates;
  logic [CACHE_WAYS-1:0] empty_ways;
  logic [CACHE_WAYS-1:0] full_ways;

  assign candidates = i_allowed & ~i_filling;
  assign empty_ways = candidates & ~i_valid;
  assign full_ways  = candidates & i_valid;

  // Lowest empty candidate
  logic [WAY_W-1:0] first_empty;

  always_comb begin
    first_empty = '0;
    for (int index = CACHE_WAYS - 1; index >= 0; index--) begin
      if (empty_ways[index]) begin
        first_empty = WAY_W'(index);
      end
    end
  end

  // The victim against every other full candidate
  logic victim_oldest;
  logic ordered;

  always_comb begin
    victim_oldest = 1'b1;
    for (int other = 0; other < CACHE_WAYS; other++) begin
      if (full_ways[other] && other != int'(way) && !age_older(i_ages, int'(way), other)) begin
        victim_oldest = 1'b0;
      end
    end
  end

  assign ordered = age_ordered(i_ages);

`ifdef FORMAL
  always_comb begin
    a_onehot : assert (onehot == (found ? CACHE_WAYS'(1) << way : '0));
    a_none : assert (candidates != '0 || !found);
    if (found) begin
      a_candidate : assert (i_allowed[way] && !i_filling[way]);
    end
    if (empty_ways != '0) begin
      a_empty_first : assert (found && way == first_empty);
    end
    if (empty_ways == '0 && found) begin
      a_oldest : assert (i_valid[way] && victim_oldest);
    end
    // Transitivity of the ages is an antecedent here, not an assumption, so
    // the other checks still cover every age word
    if (ordered && candidates != '0) begin
      a_found : assert (found);
    end
  end

  always_comb begin
    c_empty_high :
    cover (found && !i_valid[way] && int'(way) == CACHE_WAYS - 1 && i_valid[CACHE_WAYS-2:0] == '0);
    c_oldest_middle :
    cover (found && empty_ways == '0 && $countones(full_ways) >= 4 && int'(way) == 3);
    c_partition : cover (found && i_allowed == 8'h30 && i_valid == '1 && way == 3'd5);
  end
`else
  a_onehot :
  assert property (@(posedge i_clk) onehot == (found ? CACHE_WAYS'(1) << way : '0))
  else $error("nh_fv_victim: one-hot %b for way %0d, found %b", onehot, way, found);

  a_none :
  assert property (@(posedge i_clk) candidates == '0 |-> !found)
  else $error("nh_fv_victim: victim found with no candidate");

  a_candidate :
  assert property (@(posedge i_clk) found |-> i_allowed[way] && !i_filling[way])
  else $error("nh_fv_victim: way %0d outside %b or filling in %b", way, i_allowed, i_filling);

  a_empty_first :
  assert property (@(posedge i_clk) empty_ways != '0 |-> found && way == first_empty)
  else $error("nh_fv_victim: way %0d, lowest empty candidate %0d", way, first_empty);

  a_oldest :
  assert property (@(posedge i_clk) empty_ways == '0 && found |-> i_valid[way] && victim_oldest)
  else $error("nh_fv_victim: way %0d not the oldest of %b in %h", way, full_ways, i_ages);

  a_found :
  assert property (@(posedge i_clk) ordered && candidates != '0 |-> found)
  else $error("nh_fv_victim: no victim among %b in ordered ages %h", candidates, i_ages);
`endif

endmodule
