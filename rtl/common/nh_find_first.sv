// Lowest set bit of a vector. A binary tree finds the index in log2(N) mux
// levels, and the one-hot form is decoded from that index.
module nh_find_first #(
    parameter int N = 8,
    localparam int IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic [    N-1:0] i_vec,
    output logic             o_found,
    output logic [IDX_W-1:0] o_idx,
    output logic [    N-1:0] o_onehot
);

  localparam int LEVELS = $clog2(N);
  localparam int LEAVES = 1 << LEVELS;

  logic [LEAVES-1:0] leaves;

  assign leaves = LEAVES'(i_vec);

  // Found flags, level 0 is the vector itself
  for (genvar level = 0; level <= LEVELS; level++) begin : g_found
    localparam int NODES = LEAVES >> level;
    logic [NODES-1:0] found;

    if (level == 0) begin : g_leaves
      assign found = leaves;
    end else begin : g_nodes
      for (genvar node = 0; node < NODES; node++) begin : g_node
        assign found[node] = |g_found[level-1].found[2*node+:2];
      end
    end
  end

  // Index tree
  for (genvar level = 1; level <= LEVELS; level++) begin : g_index
    localparam int NODES = LEAVES >> level;
    logic [NODES-1:0][level-1:0] index;

    for (genvar node = 0; node < NODES; node++) begin : g_node
      logic left_found;
      assign left_found = g_found[level-1].found[2*node];

      if (level == 1) begin : g_pair
        assign index[node] = !left_found;
      end else begin : g_merge
        assign index[node] = left_found ? {1'b0, g_index[level-1].index[2*node]}
                                        : {1'b1, g_index[level-1].index[2*node+1]};
      end
    end
  end

  assign o_found = g_found[LEVELS].found[0];

  if (LEVELS == 0) begin : g_single
    assign o_idx = '0;
  end else begin : g_tree
    assign o_idx = g_index[LEVELS].index[0];
  end

  // One-hot
  always_comb begin
    for (int bit_index = 0; bit_index < N; bit_index++) begin
      o_onehot[bit_index] = o_found && (int'(o_idx) == bit_index);
    end
  end

`ifndef SYNTHESIS
  a_found :
  assert final ($isunknown(i_vec) || o_found == (i_vec != '0))
  else $error("nh_find_first: found flag wrong");

  a_onehot :
  assert final ($isunknown(i_vec) || ($onehot0(o_onehot) && (o_onehot & ~i_vec) == '0))
  else $error("nh_find_first: grant not one-hot inside the vector");
`endif

endmodule
