module nh_agen
  import nh_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Jobs
    input job_ctx_t [NUM_JOB_SLOTS-1:0] i_job_ctx,
    input logic                         i_job_start_valid,
    input logic     [   JOB_SLOT_W-1:0] i_job_start_slot,

    // Tokens
    input  logic   i_token_valid,
    output logic   o_token_ready,
    input  token_t i_token,

    // ROB allocation
    output logic [           1:0] o_rob_alloc_count,
    input  logic [ROB_SLOT_W-1:0] i_rob_alloc_slot,
    input  logic [  ROB_SLOT_W:0] i_rob_free_count,

    // Sector requests, one per cache bank
    output logic        [CACHE_BANKS-1:0] o_req_valid,
    input  logic        [CACHE_BANKS-1:0] i_req_ready,
    output sector_req_t [CACHE_BANKS-1:0] o_req,

    // Row metadata
    output logic      o_meta_valid,
    input  logic      i_meta_ready,
    output row_meta_t o_meta,

    // Job outcome
    output logic [NUM_JOB_SLOTS-1:0][COUNT_W-1:0] o_job_skipped,

    // Errors and ECC
    output logic        o_err_valid,
    input  logic        i_err_ready,
    output err_event_t  o_err_event,
    output ecc_count_t  o_ecc_count,
    input  ecc_inject_t i_ecc_inject,
    output logic        o_ecc_inject_done
);

endmodule
