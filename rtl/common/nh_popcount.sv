// Population count as a balanced adder tree
module nh_popcount #(
    parameter int N = 8,
    localparam int COUNT_W = $clog2(N + 1)
) (
    input  logic [      N-1:0] i_vec,
    output logic [COUNT_W-1:0] o_count
);

  localparam int LEVELS = $clog2(N);
  localparam int LEAVES = 1 << LEVELS;

  // Level l holds LEAVES >> l sums of l + 1 bits each
  for (genvar level = 0; level <= LEVELS; level++) begin : g_level
    localparam int NODES = LEAVES >> level;
    logic [NODES-1:0][level:0] total;

    if (level == 0) begin : g_leaves
      for (genvar node = 0; node < NODES; node++) begin : g_node
        if (node < N) begin : g_bit
          assign total[node] = i_vec[node];
        end else begin : g_pad
          assign total[node] = 1'b0;
        end
      end
    end else begin : g_adders
      localparam int SUM_W = level + 1;
      for (genvar node = 0; node < NODES; node++) begin : g_node
        assign total[node] = SUM_W'(g_level[level-1].total[2*node])
            + SUM_W'(g_level[level-1].total[2*node+1]);
      end
    end
  end

  // Root is LEVELS + 1 bits, one more than COUNT_W when N is not a power of two
  if (LEVELS + 1 == COUNT_W) begin : g_exact
    assign o_count = g_level[LEVELS].total[0];
  end else begin : g_trim
    logic unused_top;
    assign o_count = g_level[LEVELS].total[0][COUNT_W-1:0];
    assign unused_top = g_level[LEVELS].total[0][LEVELS];
  end

`ifndef SYNTHESIS
  a_range :
  assert final ($isunknown(i_vec) || int'(o_count) <= N)
  else $error("nh_popcount: count %0d above %0d", o_count, N);
`endif

endmodule
