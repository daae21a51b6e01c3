// Per-queue cache hit and miss counters
//
// Each cache bank reports at most one demand lookup outcome a cycle, already
// registered in the cache, so a queue can gain up to two in one cycle. A
// register write clears a counter and wins over an increment in its cycle.
module nh_regs_cache
  import nh_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Outcomes from the cache banks
    input lookup_count_t [CACHE_BANKS-1:0] i_lookup_count,

    // Clears from register writes
    input logic [NUM_QUEUES-1:0] i_clear_hit,
    input logic [NUM_QUEUES-1:0] i_clear_miss,

    output logic [NUM_QUEUES-1:0][COUNT_W-1:0] o_hit,
    output logic [NUM_QUEUES-1:0][COUNT_W-1:0] o_miss
);

  localparam int STEP_W = $clog2(CACHE_BANKS + 1);

  logic [NUM_QUEUES-1:0][ STEP_W-1:0] hit_step;
  logic [NUM_QUEUES-1:0][ STEP_W-1:0] miss_step;
  logic [NUM_QUEUES-1:0][COUNT_W-1:0] hit_r;
  logic [NUM_QUEUES-1:0][COUNT_W-1:0] miss_r;

  // Outcomes per queue
  always_comb begin
    hit_step  = '0;
    miss_step = '0;
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      for (int bank = 0; bank < CACHE_BANKS; bank++) begin
        if (int'(i_lookup_count[bank].queue) == queue) begin
          hit_step[queue]  = hit_step[queue] + STEP_W'(i_lookup_count[bank].hit);
          miss_step[queue] = miss_step[queue] + STEP_W'(i_lookup_count[bank].miss);
        end
      end
    end
  end

  // Counters
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hit_r  <= '0;
      miss_r <= '0;
    end else begin
      for (int queue = 0; queue < NUM_QUEUES; queue++) begin
        if (i_clear_hit[queue]) begin
          hit_r[queue] <= '0;
        end else begin
          hit_r[queue] <= hit_r[queue] + COUNT_W'(hit_step[queue]);
        end
        if (i_clear_miss[queue]) begin
          miss_r[queue] <= '0;
        end else begin
          miss_r[queue] <= miss_r[queue] + COUNT_W'(miss_step[queue]);
        end
      end
    end
  end

  assign o_hit  = hit_r;
  assign o_miss = miss_r;

`ifndef SYNTHESIS
  function automatic logic [COUNT_W-1:0] outcomes(input lookup_count_t [CACHE_BANKS-1:0] counts,
                                                  input int queue, input logic miss);
    outcomes = '0;
    for (int bank = 0; bank < CACHE_BANKS; bank++) begin
      if (int'(counts[bank].queue) == queue && (miss ? counts[bank].miss : counts[bank].hit)) begin
        outcomes = outcomes + 1'b1;
      end
    end
  endfunction

  for (genvar bank = 0; bank < CACHE_BANKS; bank++) begin : g_bank_check
    a_one_outcome :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(i_lookup_count[bank].hit && i_lookup_count[bank].miss))
    else $error("nh_regs_cache: bank %0d reported a hit and a miss at once", bank);
  end

  for (genvar queue = 0; queue < NUM_QUEUES; queue++) begin : g_queue_check
    a_hit_cleared :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_clear_hit[queue] |=> o_hit[queue] == '0)
    else $error("nh_regs_cache: hit counter of queue %0d not cleared", queue);

    a_miss_cleared :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_clear_miss[queue] |=> o_miss[queue] == '0)
    else $error("nh_regs_cache: miss counter of queue %0d not cleared", queue);

    a_hit_steps :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !i_clear_hit[queue] |=> o_hit[queue] - $past(
        o_hit[queue]
    ) == $past(
        outcomes(i_lookup_count, queue, 1'b0)
    ))
    else $error("nh_regs_cache: hit counter of queue %0d moved by other than its lookups", queue);

    a_miss_steps :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !i_clear_miss[queue] |=> o_miss[queue] - $past(
        o_miss[queue]
    ) == $past(
        outcomes(i_lookup_count, queue, 1'b1)
    ))
    else $error("nh_regs_cache: miss counter of queue %0d moved by other than its lookups", queue);
  end
`endif

endmodule
