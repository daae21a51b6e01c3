// nh_find_first, nh_find_first2 and nh_popcount against loops over the bits
module tb_vector #(
    parameter int N = 256,
    parameter int TRIALS = 3000
) (
    output logic o_done,
    output int   o_errors
);
  import tb_common_pkg::*;

  localparam int IDX_W = (N > 1) ? $clog2(N) : 1;
  localparam int COUNT_W = $clog2(N + 1);

  logic [      N-1:0] vec;
  logic               found;
  logic [  IDX_W-1:0] idx;
  logic [      N-1:0] onehot;
  logic               first_found;
  logic [  IDX_W-1:0] first_idx;
  logic [      N-1:0] first_onehot;
  logic               second_found;
  logic [  IDX_W-1:0] second_idx;
  logic [      N-1:0] second_onehot;
  logic [COUNT_W-1:0] count;

  nh_find_first #(
      .N(N)
  ) u_find_first (
      .i_vec   (vec),
      .o_found (found),
      .o_idx   (idx),
      .o_onehot(onehot)
  );

  nh_find_first2 #(
      .N(N)
  ) u_find_first2 (
      .i_vec          (vec),
      .o_first_found  (first_found),
      .o_first_idx    (first_idx),
      .o_first_onehot (first_onehot),
      .o_second_found (second_found),
      .o_second_idx   (second_idx),
      .o_second_onehot(second_onehot)
  );

  nh_popcount #(
      .N(N)
  ) u_popcount (
      .i_vec  (vec),
      .o_count(count)
  );

  task automatic fail(string what);
    o_errors++;
    if (o_errors <= 10) $display("ERROR tb_vector N=%0d: %s", N, what);
  endtask

  // Edges first (empty, full, each single bit, each pair of neighbours, each
  // single clear bit), then random vectors from dense to sparse
  localparam int EDGES = 2 + 3 * N;

  initial begin
    o_done   = 1'b0;
    o_errors = 0;

    for (int trial = 0; trial < EDGES + TRIALS; trial++) begin
      int lowest;
      int next;
      int ones;
      if (trial < 2) begin
        vec = (trial == 0) ? '0 : '1;
      end else if (trial < EDGES) begin
        int index;
        index = (trial - 2) / 3;
        case ((trial - 2) % 3)
          0: vec = N'(1) << index;
          1: vec = (N'(1) << index) | (N'(1) << ((index + 1) % N));
          default: vec = ~(N'(1) << index);
        endcase
      end else begin
        vec = N'(random_wide());
        for (int pass = 0; pass < (trial % 4) * 2; pass++) vec &= N'(random_wide());
      end
      #1;

      lowest = -1;
      next   = -1;
      ones   = 0;
      for (int index = 0; index < N; index++) begin
        if (vec[index]) begin
          ones++;
          if (lowest < 0) lowest = index;
          else if (next < 0) next = index;
        end
      end

      if (found != (lowest >= 0) || (lowest >= 0 && (int'(idx) != lowest
          || onehot != N'(1) << lowest)) || (lowest < 0 && onehot != '0)) begin
        fail($sformatf("find_first of %h: %b %0d, model %0d", vec, found, idx, lowest));
      end
      if (first_found != (lowest >= 0) || (lowest >= 0 && (int'(first_idx) != lowest
          || first_onehot != N'(1) << lowest)) || (lowest < 0 && first_onehot != '0)) begin
        fail($sformatf(
             "find_first2 first of %h: %b %0d, model %0d", vec, first_found, first_idx, lowest));
      end
      if (second_found != (next >= 0) || (next >= 0 && (int'(second_idx) != next
          || second_onehot != N'(1) << next)) || (next < 0 && second_onehot != '0)) begin
        fail($sformatf(
             "find_first2 second of %h: %b %0d, model %0d", vec, second_found, second_idx, next));
      end
      if (int'(count) != ones) fail($sformatf("popcount of %h: %0d, model %0d", vec, count, ones));
    end

    o_done = 1'b1;
  end

endmodule
