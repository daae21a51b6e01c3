module nh_cache
  import nh_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Sector requests, one per bank
    input  logic        [CACHE_BANKS-1:0] i_req_valid,
    output logic        [CACHE_BANKS-1:0] o_req_ready,
    input  sector_req_t [CACHE_BANKS-1:0] i_req,

    // Hit data into the ROB
    output logic       [CACHE_BANKS-1:0] o_hit_valid,
    input  logic       [CACHE_BANKS-1:0] i_hit_ready,
    output rob_write_t [CACHE_BANKS-1:0] o_hit,

    // Invalidate
    input  logic     i_inv_valid,
    output logic     o_inv_ready,
    input  inv_req_t i_inv,
    output logic     o_inv_done,

    // Reset walk done
    output logic o_init_done,

    // Signals to and from nh_mshr are added here by the cache design

    // Errors and ECC (tag, LRU, data)
    output logic              o_err_valid,
    input  logic              i_err_ready,
    output err_event_t        o_err_event,
    output ecc_count_t        o_ecc_count_tag,
    output ecc_count_t        o_ecc_count_lru,
    output ecc_count_t        o_ecc_count_data,
    input  ecc_inject_t       i_ecc_inject,
    output logic        [2:0] o_ecc_inject_done
);

endmodule
