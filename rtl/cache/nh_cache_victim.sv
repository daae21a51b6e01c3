// Victim way of a missing lookup, limited to the ways its queue may allocate.
// A candidate is an allowed way that is not filling. We take the lowest
// candidate that is not valid, else the least recently used valid candidate
// by the set's age matrix. With no candidate the miss bypasses the cache.
module nh_cache_victim
  import nh_pkg::*;
  import nh_cache_pkg::*;
(
    input  logic [CACHE_WAYS-1:0] i_allowed,
    input  logic [CACHE_WAYS-1:0] i_valid,
    input  logic [CACHE_WAYS-1:0] i_filling,
    input  logic [     LRU_W-1:0] i_ages,
    output logic                  o_found,
    output logic [     WAY_W-1:0] o_way,
    output logic [CACHE_WAYS-1:0] o_onehot
);

  logic [CACHE_WAYS-1:0] candidates;
  logic [CACHE_WAYS-1:0] empty_ways;
  logic [CACHE_WAYS-1:0] oldest;
  logic [CACHE_WAYS-1:0] choice;

  // Candidates
  assign candidates = i_allowed & ~i_filling;
  assign empty_ways = candidates & ~i_valid;
  assign oldest = lru_oldest(i_ages, candidates);

  // Empty ways first, then the oldest. The oldest is taken only when every
  // candidate is valid, so we leave the valid bits out of its input to keep
  // them off the age compare.
  assign choice = (empty_ways != '0) ? empty_ways : oldest;

  nh_find_first #(
      .N(CACHE_WAYS)
  ) u_pick (
      .i_vec   (choice),
      .o_found (o_found),
      .o_idx   (o_way),
      .o_onehot(o_onehot)
  );

`ifndef SYNTHESIS
  a_victim_candidate :
  assert final ($isunknown(candidates) || !o_found || candidates[o_way])
  else $error("nh_cache_victim: victim is not a candidate");

  a_empty_first :
  assert final ($isunknown(empty_ways) || empty_ways == '0 || (o_found && empty_ways[o_way]))
  else $error("nh_cache_victim: an empty candidate was passed over");
`endif

endmodule
