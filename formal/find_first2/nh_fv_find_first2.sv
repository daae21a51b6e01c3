// Formal harness for nh_find_first2 against a plain scan from bit 0: the two
// lowest set bits, both found flags and both one-hot forms
module nh_fv_find_first2 #(
    parameter  int N     = 8,
    localparam int IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input logic         i_clk,
    input logic [N-1:0] i_vec
);

  logic             first_found;
  logic [IDX_W-1:0] first_idx;
  logic [    N-1:0] first_onehot;
  logic             second_found;
  logic [IDX_W-1:0] second_idx;
  logic [    N-1:0] second_onehot;

  nh_find_first2 #(
      .N(N)
  ) u_dut (
      .i_vec          (i_vec),
      .o_first_found  (first_found),
      .o_first_idx    (first_idx),
      .o_first_onehot (first_onehot),
      .o_second_found (second_found),
      .o_second_idx   (second_idx),
      .o_second_onehot(second_onehot)
  );

  // Reference scan
  logic             ref_first_found;
  logic [IDX_W-1:0] ref_first_idx;
  logic             ref_second_found;
  logic [IDX_W-1:0] ref_second_idx;
  logic [    N-1:0] ref_first_onehot;
  logic [    N-1:0] ref_second_onehot;

  always_comb begin
    ref_first_found = 1'b0;
    ref_first_idx = '0;
    ref_second_found = 1'b0;
    ref_second_idx = '0;
    for (int index = 0; index < N; index++) begin
      if (i_vec[index] && ref_first_found && !ref_second_found) begin
        ref_second_found = 1'b1;
        ref_second_idx   = IDX_W'(index);
      end
      if (i_vec[index] && !ref_first_found) begin
        ref_first_found = 1'b1;
        ref_first_idx   = IDX_W'(index);
      end
    end
    ref_first_onehot  = ref_first_found ? N'(1) << ref_first_idx : '0;
    ref_second_onehot = ref_second_found ? N'(1) << ref_second_idx : '0;
  end

`ifdef FORMAL
  always_comb begin
    a_first :
    assert (first_found == ref_first_found && first_onehot == ref_first_onehot
        && (!ref_first_found || first_idx == ref_first_idx));
    a_second :
    assert (second_found == ref_second_found && second_onehot == ref_second_onehot
        && (!ref_second_found || second_idx == ref_second_idx));
  end

  always_comb begin
    c_top_two : cover (second_found && int'(first_idx) == N - 2 && int'(second_idx) == N - 1);
  end
`else
  a_first :
  assert property (@(posedge i_clk) (first_found == (i_vec != '0))
      and (first_found |-> first_idx == ref_first_idx && first_onehot == ref_first_onehot))
  else $error("nh_fv_find_first2: first %0d for %b", first_idx, i_vec);

  a_second :
  assert property (@(posedge i_clk) (second_found == ($countones(
      i_vec
  ) >= 2)) and(second_found |-> second_idx == ref_second_idx && second_onehot == ref_second_onehot))
  else $error("nh_fv_find_first2: second %0d for %b", second_idx, i_vec);

  a_empty :
  assert property (@(posedge i_clk)
      (!first_found |-> first_onehot == '0) and (!second_found |-> second_onehot == '0))
  else $error("nh_fv_find_first2: one-hot set without a found bit for %b", i_vec);

  a_distinct :
  assert property (@(posedge i_clk) second_found |-> first_idx < second_idx)
  else $error("nh_fv_find_first2: second %0d not above first %0d", second_idx, first_idx);
`endif

endmodule
