// Refetches that nh_mshr loads straight into a read port's AR register. A
// refetch goes in its allocation cycle when its port's register is free, bank
// 0 first, or a cycle ahead under the bank's candidate when nh_cache asks for
// it. An ahead load is remembered for a cycle, so that the allocation that
// follows finds its read on AR, on the port it went to.
module nh_mshr_direct
  import nh_pkg::*;
  import nh_cache_pkg::*;
#(
    // The names hide the package's on purpose, as in nh_mshr
    /* verilator lint_off VARHIDDEN */
    parameter int MSHR_W = $clog2(nh_pkg::NUM_MSHRS)
    /* verilator lint_on VARHIDDEN */
) (
    input logic i_clk,
    input logic i_rst_n,

    // Allocations, ahead requests and each bank's candidate and port
    input logic        [CACHE_BANKS-1:0]                    i_alloc_valid,
    input mshr_alloc_t [CACHE_BANKS-1:0]                    i_alloc,
    input logic        [CACHE_BANKS-1:0]                    i_refetch_ahead,
    input logic        [CACHE_BANKS-1:0][SECTOR_ADDR_W-1:0] i_refetch_ahead_sector,
    input logic        [CACHE_BANKS-1:0][       MSHR_W-1:0] i_cand_idx,
    input logic        [CACHE_BANKS-1:0]                    i_alloc_port,

    // AR registers free in this cycle, and the loads into them
    input  logic [NUM_READ_PORTS-1:0]                    i_ar_free,
    output logic [NUM_READ_PORTS-1:0]                    o_direct_valid,
    output logic [NUM_READ_PORTS-1:0][       MSHR_W-1:0] o_direct_mshr,
    output logic [NUM_READ_PORTS-1:0][SECTOR_ADDR_W-1:0] o_direct_sector,

    // Banks whose refetch went on AR now, went ahead now, or went ahead in
    // the last cycle and on which port
    output logic [CACHE_BANKS-1:0] o_direct_go,
    output logic [CACHE_BANKS-1:0] o_ahead_go,
    output logic [CACHE_BANKS-1:0] o_ahead_on_ar,
    output logic [CACHE_BANKS-1:0] o_ahead_port
);

  logic [CACHE_BANKS-1:0] ahead_on_ar_r;
  logic [CACHE_BANKS-1:0] ahead_port_r;

  // The ahead request comes late, from the data RAM's decode in nh_cache, so
  // it only picks among loads whose fields come from registers.
  always_comb begin
    o_direct_valid  = '0;
    o_direct_mshr   = '0;
    o_direct_sector = '0;
    o_direct_go     = '0;
    o_ahead_go      = '0;
    for (int bank = 0; bank < CACHE_BANKS; bank++) begin
      if (i_alloc_valid[bank] && i_alloc[bank].refetch && !ahead_on_ar_r[bank]
          && i_ar_free[i_alloc_port[bank]] && !o_direct_valid[i_alloc_port[bank]]) begin
        o_direct_go[bank] = 1'b1;
        o_direct_valid[i_alloc_port[bank]] = 1'b1;
        o_direct_mshr[i_alloc_port[bank]] = i_alloc[bank].mshr;
        o_direct_sector[i_alloc_port[bank]] = i_alloc[bank].sector;
      end
    end
    for (int bank = 0; bank < CACHE_BANKS; bank++) begin
      if (i_refetch_ahead[bank] && i_ar_free[i_alloc_port[bank]]
          && !o_direct_valid[i_alloc_port[bank]]) begin
        o_ahead_go[bank] = 1'b1;
        o_direct_valid[i_alloc_port[bank]] = 1'b1;
        o_direct_mshr[i_alloc_port[bank]] = i_cand_idx[bank];
        o_direct_sector[i_alloc_port[bank]] = i_refetch_ahead_sector[bank];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ahead_on_ar_r <= '0;
    end else begin
      ahead_on_ar_r <= o_ahead_go;
    end
  end

  always_ff @(posedge i_clk) begin
    ahead_port_r <= i_alloc_port;
  end

  assign o_ahead_on_ar = ahead_on_ar_r;
  assign o_ahead_port  = ahead_port_r;

`ifndef SYNTHESIS
  for (genvar port = 0; port < NUM_READ_PORTS; port++) begin : g_sva_port
    a_direct_into_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_direct_valid[port] |-> i_ar_free[port])
    else $error("nh_mshr_direct: AR register loaded while it was held");
  end
`endif

endmodule
