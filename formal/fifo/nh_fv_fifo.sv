// Formal harness for nh_fifo: occupancy, and one tagged word that must leave
// at its own place in line with its own data
module nh_fv_fifo #(
    parameter  int WIDTH   = 4,
    parameter  int DEPTH   = 3,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_push_valid,
    input logic [WIDTH-1:0] i_push_data,
    input logic             i_pop_ready,
    input logic             i_mark
);

  logic               push_ready;
  logic               pop_valid;
  logic [  WIDTH-1:0] pop_data;
  logic [COUNT_W-1:0] count;
  logic               empty;
  logic               full;

  nh_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(i_push_valid),
      .o_push_ready(push_ready),
      .i_push_data (i_push_data),
      .o_pop_valid (pop_valid),
      .i_pop_ready (i_pop_ready),
      .o_pop_data  (pop_data),
      .o_count     (count),
      .o_empty     (empty),
      .o_full      (full)
  );

  logic push;
  logic pop;

  assign push = i_push_valid && push_ready;
  assign pop  = pop_valid && i_pop_ready;

  // Words held
  logic [COUNT_W-1:0] held_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
    end else begin
      held_r <= held_r + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  // Tagged word and the words ahead of it
  logic               tag_push;
  logic               tag_pop;
  logic               tagged_r;
  logic [  WIDTH-1:0] tag_data_r;
  logic [COUNT_W-1:0] ahead_r;

  assign tag_push = push && i_mark && !tagged_r;
  assign tag_pop  = pop && tagged_r && (ahead_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tagged_r <= 1'b0;
      ahead_r  <= '0;
    end else if (tag_push) begin
      tagged_r <= 1'b1;
      ahead_r  <= held_r - COUNT_W'(pop);
    end else if (tag_pop) begin
      tagged_r <= 1'b0;
    end else if (pop && tagged_r) begin
      ahead_r <= ahead_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (tag_push) begin
      tag_data_r <= i_push_data;
    end
  end

  // Head as it stood in the last cycle
  logic             head_waiting_r;
  logic [WIDTH-1:0] head_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_waiting_r <= 1'b0;
    end else begin
      head_waiting_r <= pop_valid && !i_pop_ready;
    end
  end

  always_ff @(posedge i_clk) begin
    head_data_r <= pop_data;
  end

`ifdef FORMAL
  // Reset in the first cycle
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  always_comb begin
    if (first_r) begin
      m_reset_first : assume (!i_rst_n);
    end
  end

  always_comb begin
    if (i_rst_n) begin
      a_count : assert (count == held_r);
      a_flags :
      assert (empty == (held_r == '0) && full == (int'(held_r) == DEPTH)
          && pop_valid == !empty && push_ready == !full);
      a_tag_inside : assert (!tagged_r || ahead_r < held_r);
      if (tag_pop) begin
        a_tag_data : assert (pop_data == tag_data_r);
      end
      if (head_waiting_r) begin
        a_head_hold : assert (pop_valid && pop_data == head_data_r);
      end
    end
  end

  always_comb begin
    c_tag_last : cover (i_rst_n && tag_pop && int'(ahead_r) == 0 && int'(held_r) == DEPTH);
  end
`else
  a_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count == held_r)
  else $error("nh_fv_fifo: count %0d with %0d words held", count, held_r);

  a_flags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (empty == (held_r == '0)) && (full == (int'(held_r) == DEPTH))
      && (pop_valid != empty) && (push_ready != full))
  else $error("nh_fv_fifo: flags disagree with the words held");

  a_tag_inside :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tagged_r |-> ahead_r < held_r)
  else $error("nh_fv_fifo: tagged word lost");

  a_tag_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tag_pop |-> pop_data == tag_data_r)
  else $error("nh_fv_fifo: tagged word left as %h, pushed as %h", pop_data, tag_data_r);

  a_head_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pop_valid && !i_pop_ready |=> pop_valid && $stable(
      pop_data
  ))
  else $error("nh_fv_fifo: head changed before it was taken");
`endif

endmodule
