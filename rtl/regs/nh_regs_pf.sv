// Prefetch counters
//
// nh_pf reports its increments once a cycle in one record, and each counter
// takes its own field. A register write clears a counter and wins over an
// increment in its cycle.
module nh_regs_pf
  import nh_pkg::*;
#(
    localparam int PF_COUNTERS = 6,
    localparam int COUNTER_W   = 3
) (
    input logic i_clk,
    input logic i_rst_n,

    input pf_count_t                   i_pf_count,
    input logic      [PF_COUNTERS-1:0] i_clear,

    // Register read, zero past the last counter
    input  logic [COUNTER_W-1:0] i_read_index,
    output logic [  COUNT_W-1:0] o_read_count
);

  // Counter order, as the registers lie from PF_ROWS
  localparam int PF_ROWS = 0;
  localparam int PF_SKIPPED = 1;
  localparam int PF_ROWS_DROPPED = 2;
  localparam int PF_PRESENT = 3;
  localparam int PF_FETCHED = 4;
  localparam int PF_DROPPED = 5;

  logic [PF_COUNTERS-1:0][COUNT_W-1:0] step;
  logic [PF_COUNTERS-1:0][COUNT_W-1:0] count_r;

  always_comb begin
    step[PF_ROWS] = COUNT_W'(i_pf_count.rows);
    step[PF_SKIPPED] = COUNT_W'(i_pf_count.skipped);
    step[PF_ROWS_DROPPED] = COUNT_W'(i_pf_count.rows_dropped);
    step[PF_PRESENT] = COUNT_W'(i_pf_count.present);
    step[PF_FETCHED] = COUNT_W'(i_pf_count.fetched);
    step[PF_DROPPED] = COUNT_W'(i_pf_count.dropped);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else begin
      for (int counter = 0; counter < PF_COUNTERS; counter++) begin
        if (i_clear[counter]) begin
          count_r[counter] <= '0;
        end else begin
          count_r[counter] <= count_r[counter] + step[counter];
        end
      end
    end
  end

  always_comb begin
    o_read_count = '0;
    for (int counter = 0; counter < PF_COUNTERS; counter++) begin
      if (int'(i_read_index) == counter) begin
        o_read_count = count_r[counter];
      end
    end
  end

`ifndef SYNTHESIS
  for (genvar counter = 0; counter < PF_COUNTERS; counter++) begin : g_counter_check
    a_cleared :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_clear[counter] |=> count_r[counter] == '0)
    else $error("nh_regs_pf: counter %0d not cleared", counter);

    a_steps :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !i_clear[counter] |=> count_r[counter] - $past(
        count_r[counter]
    ) == $past(
        step[counter]
    ))
    else $error("nh_regs_pf: counter %0d moved by other than its increments", counter);
  end

  a_one_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_clear))
  else $error("nh_regs_pf: two counters cleared by one write");
`endif

endmodule
