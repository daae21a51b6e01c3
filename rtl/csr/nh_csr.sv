module nh_csr
  import nh_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Jobs
    input  job_ctx_t  [NUM_JOB_SLOTS-1:0] i_job_ctx,
    input  logic                          i_dispatch_valid,
    output logic                          o_dispatch_ready,
    input  dispatch_t                     i_dispatch,
    input  logic                          i_abort_valid,
    input  logic      [   JOB_SLOT_W-1:0] i_abort_slot,

    // Control reads
    output logic         o_ctrl_rd_req_valid,
    input  logic         i_ctrl_rd_req_ready,
    output ctrl_rd_req_t o_ctrl_rd_req,
    input  logic         i_ctrl_rd_rsp_valid,
    input  ctrl_rd_rsp_t i_ctrl_rd_rsp,

    // Tokens
    output logic   o_token_valid,
    input  logic   i_token_ready,
    output token_t o_token,

    // Job outcome
    output job_end_t [NUM_JOB_SLOTS-1:0] o_job_end,

    // Errors and ECC
    output logic        o_err_valid,
    input  logic        i_err_ready,
    output err_event_t  o_err_event,
    output ecc_count_t  o_ecc_count,
    input  ecc_inject_t i_ecc_inject,
    output logic        o_ecc_inject_done
);

endmodule
