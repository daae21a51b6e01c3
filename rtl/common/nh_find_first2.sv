// The two lowest set bits of a vector, for taking two free entries per cycle.
// Each tree node keeps whether it holds at least one and at least two set bits
// and the indices of its two lowest, so both answers come out of one
// log2(N)-deep tree instead of two searches in a row.
module nh_find_first2 #(
    parameter int N = 256,
    localparam int IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic [    N-1:0] i_vec,
    output logic             o_first_found,
    output logic [IDX_W-1:0] o_first_idx,
    output logic [    N-1:0] o_first_onehot,
    output logic             o_second_found,
    output logic [IDX_W-1:0] o_second_idx,
    output logic [    N-1:0] o_second_onehot
);

  localparam int LEVELS = $clog2(N);
  localparam int LEAVES = 1 << LEVELS;

  logic [LEAVES-1:0] leaves;

  assign leaves = LEAVES'(i_vec);

  // At least one set bit, level 0 is the vector itself
  for (genvar level = 0; level <= LEVELS; level++) begin : g_one
    localparam int NODES = LEAVES >> level;
    logic [NODES-1:0] found;

    if (level == 0) begin : g_leaves
      assign found = leaves;
    end else begin : g_nodes
      for (genvar node = 0; node < NODES; node++) begin : g_node
        assign found[node] = |g_one[level-1].found[2*node+:2];
      end
    end
  end

  // At least two set bits, and the two indices
  for (genvar level = 1; level <= LEVELS; level++) begin : g_two
    localparam int NODES = LEAVES >> level;
    logic [NODES-1:0] found;
    logic [NODES-1:0][level-1:0] first;
    logic [NODES-1:0][level-1:0] second;

    for (genvar node = 0; node < NODES; node++) begin : g_node
      logic left_one;
      logic right_one;
      assign left_one  = g_one[level-1].found[2*node];
      assign right_one = g_one[level-1].found[2*node+1];

      if (level == 1) begin : g_pair
        assign found[node]  = left_one && right_one;
        assign first[node]  = !left_one;
        assign second[node] = 1'b1;
      end else begin : g_merge
        logic left_two;
        assign left_two = g_two[level-1].found[2*node];
        assign found[node] = left_two || g_two[level-1].found[2*node+1] || (left_one && right_one);
        assign first[node] = left_one ? {1'b0, g_two[level-1].first[2*node]}
                                      : {1'b1, g_two[level-1].first[2*node+1]};
        always_comb begin
          if (left_two) begin
            second[node] = {1'b0, g_two[level-1].second[2*node]};
          end else if (left_one) begin
            second[node] = {1'b1, g_two[level-1].first[2*node+1]};
          end else begin
            second[node] = {1'b1, g_two[level-1].second[2*node+1]};
          end
        end
      end
    end
  end

  assign o_first_found = g_one[LEVELS].found[0];

  if (LEVELS == 0) begin : g_single
    assign o_first_idx = '0;
    assign o_second_found = 1'b0;
    assign o_second_idx = '0;
  end else begin : g_tree
    assign o_first_idx = g_two[LEVELS].first[0];
    assign o_second_found = g_two[LEVELS].found[0];
    assign o_second_idx = g_two[LEVELS].second[0];
  end

  // One-hot
  always_comb begin
    for (int bit_index = 0; bit_index < N; bit_index++) begin
      o_first_onehot[bit_index]  = o_first_found && (int'(o_first_idx) == bit_index);
      o_second_onehot[bit_index] = o_second_found && (int'(o_second_idx) == bit_index);
    end
  end

`ifndef SYNTHESIS
  a_order :
  assert final ($isunknown(i_vec) || !o_second_found || o_first_idx < o_second_idx)
  else $error("nh_find_first2: second index not above the first");

  a_inside :
  assert final ($isunknown(i_vec) || ((o_first_onehot | o_second_onehot) & ~i_vec) == '0)
  else $error("nh_find_first2: a found bit is not set in the vector");

  a_second_needs_first :
  assert final ($isunknown(i_vec) || !o_second_found || o_first_found)
  else $error("nh_find_first2: second found without a first");
`endif

endmodule
