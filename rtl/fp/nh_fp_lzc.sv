// Leading-zero count as a balanced tree
module nh_fp_lzc #(
    parameter int WIDTH   = 32,
    parameter int COUNT_W = $clog2(WIDTH + 1)
) (
    input  logic [  WIDTH-1:0] i_value,
    output logic [COUNT_W-1:0] o_count,
    output logic               o_zero
);

  localparam int LEVELS = (WIDTH > 1) ? $clog2(WIDTH) : 1;
  localparam int PADDED = 1 << LEVELS;

  // Leaves in reverse order, so node 0 holds the most significant bits
  logic [PADDED-1:0] leaf_zero;

  for (genvar bit_index = 0; bit_index < PADDED; bit_index++) begin : g_leaf
    if (bit_index < WIDTH) begin : g_real
      assign leaf_zero[bit_index] = ~i_value[WIDTH-1-bit_index];
    end else begin : g_pad
      assign leaf_zero[bit_index] = 1'b1;
    end
  end

  // Each level merges pairs: the upper half wins unless it is all zero
  for (genvar level = 1; level <= LEVELS; level++) begin : g_level
    localparam int NODES = PADDED >> level;
    logic [NODES-1:0] zero;
    logic [NODES-1:0][level-1:0] count;

    for (genvar node = 0; node < NODES; node++) begin : g_node
      if (level == 1) begin : g_first
        assign zero[node]  = leaf_zero[2*node] & leaf_zero[2*node+1];
        assign count[node] = leaf_zero[2*node];
      end else begin : g_merge
        logic upper_zero;
        assign upper_zero = g_level[level-1].zero[2*node];
        assign zero[node] = upper_zero & g_level[level-1].zero[2*node+1];
        assign count[node] = upper_zero ? {1'b1, g_level[level-1].count[2*node+1]}
                                        : {1'b0, g_level[level-1].count[2*node]};
      end
    end
  end

  // An all-zero input counts WIDTH
  logic [COUNT_W-1:0] tree_count;

  always_comb begin
    tree_count = '0;
    tree_count[LEVELS-1:0] = g_level[LEVELS].count[0];
  end

  assign o_zero  = g_level[LEVELS].zero[0];
  assign o_count = o_zero ? COUNT_W'(WIDTH) : tree_count;

`ifndef SYNTHESIS
  // The count stops on a one
  a_zero_flag :
  assert final ($isunknown(i_value) || o_zero == (i_value == '0));

  a_count_on_one :
  assert final ($isunknown(i_value) || o_zero || i_value[WIDTH-1-int'(o_count)]);
`endif

endmodule
