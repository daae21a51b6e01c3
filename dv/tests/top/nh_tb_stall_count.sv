// Transfer and stall cycles of a set of valid/ready boundaries, for throughput runs
module nh_tb_stall_count #(
    parameter int CHANNELS = 1
) (
    input  logic                     i_clk,
    input  logic [     CHANNELS-1:0] i_valid,
    input  logic [     CHANNELS-1:0] i_ready,
    output logic [32*CHANNELS-1:0] o_transfers,
    output logic [32*CHANNELS-1:0] o_stalls
);

  // Free-running: the test takes differences over its window
  initial begin
    o_transfers = '0;
    o_stalls = '0;
  end

  always @(posedge i_clk) begin
    for (int channel = 0; channel < CHANNELS; channel++) begin
      if (i_valid[channel] && i_ready[channel]) begin
        o_transfers[32*channel+:32] <= o_transfers[32*channel+:32] + 1'b1;
      end
      if (i_valid[channel] && !i_ready[channel]) begin
        o_stalls[32*channel+:32] <= o_stalls[32*channel+:32] + 1'b1;
      end
    end
  end

endmodule
