module nh_red
  import nh_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Jobs
    input job_ctx_t [NUM_JOB_SLOTS-1:0] i_job_ctx,

    // Lane beats
    input  logic       i_beat_valid,
    output logic       o_beat_ready,
    input  lane_beat_t i_beat,

    // Pooled chunks
    output logic        o_final_valid,
    input  logic        i_final_ready,
    output final_beat_t o_final,

    // Errors and ECC
    output logic        o_err_valid,
    input  logic        i_err_ready,
    output err_event_t  o_err_event,
    output ecc_count_t  o_ecc_count,
    input  ecc_inject_t i_ecc_inject,
    output logic        o_ecc_inject_done
);

endmodule
