// First-word fall-through FIFO in flops, any depth from two up. A push and a
// pop can happen in the same cycle, so a steady stream moves one word a cycle.
module nh_fifo #(
    parameter  int WIDTH   = 32,
    parameter  int DEPTH   = 4,
    localparam int PTR_W   = $clog2(DEPTH),
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_push_valid,
    output logic               o_push_ready,
    input  logic [  WIDTH-1:0] i_push_data,
    output logic               o_pop_valid,
    input  logic               i_pop_ready,
    output logic [  WIDTH-1:0] o_pop_data,
    output logic [COUNT_W-1:0] o_count,
    output logic               o_empty,
    output logic               o_full
);

  logic [  WIDTH-1:0] mem_r         [DEPTH];
  logic [  PTR_W-1:0] write_ptr_r;
  logic [  PTR_W-1:0] write_ptr_nxt;
  logic [  PTR_W-1:0] read_ptr_r;
  logic [  PTR_W-1:0] read_ptr_nxt;
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;
  logic               empty_r;
  logic               full_r;
  logic               push;
  logic               pop;

  // The push ready is a flop output, so a full FIFO refuses a push even in a
  // cycle that pops.
  assign o_push_ready = !full_r;
  assign o_pop_valid = !empty_r;
  assign push = i_push_valid && o_push_ready;
  assign pop = o_pop_valid && i_pop_ready;

  // Pointers
  always_comb begin
    write_ptr_nxt = write_ptr_r;
    read_ptr_nxt  = read_ptr_r;
    if (push) begin
      write_ptr_nxt = (int'(write_ptr_r) == DEPTH - 1) ? '0 : write_ptr_r + 1'b1;
    end
    if (pop) begin
      read_ptr_nxt = (int'(read_ptr_r) == DEPTH - 1) ? '0 : read_ptr_r + 1'b1;
    end
  end

  // Count and flags
  always_comb begin
    count_nxt = count_r;
    if (push && !pop) begin
      count_nxt = count_r + 1'b1;
    end else if (pop && !push) begin
      count_nxt = count_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_ptr_r <= '0;
      read_ptr_r <= '0;
      count_r <= '0;
      empty_r <= 1'b1;
      full_r <= 1'b0;
    end else begin
      write_ptr_r <= write_ptr_nxt;
      read_ptr_r <= read_ptr_nxt;
      count_r <= count_nxt;
      empty_r <= (count_nxt == '0);
      full_r <= (int'(count_nxt) == DEPTH);
    end
  end

  // Storage
  always_ff @(posedge i_clk) begin
    if (push) begin
      mem_r[write_ptr_r] <= i_push_data;
    end
  end

  // Head mux over the DEPTH entries only, so a depth that is not a power of
  // two leaves no pointer value that reads past the array
  always_comb begin
    o_pop_data = '0;
    for (int entry = 0; entry < DEPTH; entry++) begin
      if (int'(read_ptr_r) == entry) begin
        o_pop_data = mem_r[entry];
      end
    end
  end

  assign o_count = count_r;
  assign o_empty = empty_r;
  assign o_full  = full_r;

  if (DEPTH < 2) begin : g_bad_depth
    $fatal(1, "nh_fifo: DEPTH %0d below 2", DEPTH);
  end

`ifndef SYNTHESIS
  a_no_push_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> !full_r)
  else $error("nh_fifo: push while full");

  a_no_pop_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop |-> !empty_r)
  else $error("nh_fifo: pop while empty");

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(count_r) <= DEPTH)
  else $error("nh_fifo: count %0d above depth", count_r);

  a_flags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      empty_r == (count_r == '0) && full_r == (int'(count_r) == DEPTH))
  else $error("nh_fifo: flags disagree with the count");

  a_pointers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(read_ptr_r) < DEPTH && int'(write_ptr_r) < DEPTH
      && ((write_ptr_r >= read_ptr_r) ? int'(write_ptr_r) - int'(read_ptr_r)
          : int'(write_ptr_r) + DEPTH - int'(read_ptr_r)) == (full_r ? 0 : int'(count_r)))
  else $error("nh_fifo: pointers disagree with the count");

  a_pop_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_pop_valid && !i_pop_ready |=> o_pop_valid && $stable(
      o_pop_data
  ))
  else $error("nh_fifo: head changed before it was taken");
`endif

endmodule
