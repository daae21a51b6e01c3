// Formal harness for lru_touch of nh_cache_pkg: the reset word is a total
// order, and a touch keeps a total order with the touched way most recent
module nh_fv_lru
  import nh_pkg::*;
  import nh_cache_pkg::*;
  import nh_fv_lru_pkg::*;
(
    input logic             i_clk,
    input logic [LRU_W-1:0] i_ages,
    input logic [WAY_W-1:0] i_way
);

  logic [LRU_W-1:0] touched;
  logic             ordered_before;
  logic             ordered_after;
  logic             reset_ordered;
  logic             way_recent;
  logic             others_kept;

  assign touched = lru_touch(i_ages, i_way);
  assign ordered_before = age_ordered(i_ages);
  assign ordered_after = age_ordered(touched);
  assign reset_ordered = age_ordered('0);

  // Touched way against every other, and the pairs without it
  always_comb begin
    logic older_after;
    logic older_before;
    way_recent  = 1'b1;
    others_kept = 1'b1;
    for (int a = 0; a < CACHE_WAYS; a++) begin
      if (a != int'(i_way) && !age_older(touched, a, int'(i_way))) begin
        way_recent = 1'b0;
      end
      for (int b = 0; b < CACHE_WAYS; b++) begin
        older_after  = age_older(touched, a, b);
        older_before = age_older(i_ages, a, b);
        if (a != int'(i_way) && b != int'(i_way) && older_after != older_before) begin
          others_kept = 1'b0;
        end
      end
    end
  end

`ifdef FORMAL
  always_comb begin
    a_reset_order : assert (reset_ordered);
    a_recent : assert (way_recent);
    a_others_kept : assert (others_kept);
    if (ordered_before) begin
      a_order_kept : assert (ordered_after);
    end
  end

  always_comb begin
    c_reorder : cover (ordered_before && touched != i_ages && int'(i_way) == 2);
  end
`else
  a_reset_order :
  assert property (@(posedge i_clk) reset_ordered)
  else $error("nh_fv_lru: the reset word is not a total order");

  a_recent :
  assert property (@(posedge i_clk) way_recent)
  else $error("nh_fv_lru: way %0d not most recent after its touch of %h", i_way, i_ages);

  a_others_kept :
  assert property (@(posedge i_clk) others_kept)
  else $error("nh_fv_lru: touch of way %0d reordered other ways in %h", i_way, i_ages);

  a_order_kept :
  assert property (@(posedge i_clk) ordered_before |-> ordered_after)
  else $error("nh_fv_lru: touch of way %0d broke the order of %h", i_way, i_ages);
`endif

endmodule
