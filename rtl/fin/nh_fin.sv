module nh_fin
  import nh_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Jobs
    input job_ctx_t [NUM_JOB_SLOTS-1:0] i_job_ctx,
    input logic                         i_job_start_valid,
    input logic     [   JOB_SLOT_W-1:0] i_job_start_slot,

    // Pooled chunks
    input  logic        i_final_valid,
    output logic        o_final_ready,
    input  final_beat_t i_final,

    // Output beats
    output logic      o_out_valid,
    input  logic      i_out_ready,
    output out_beat_t o_out,

    // Job outcome
    output fin_job_t [NUM_JOB_SLOTS-1:0] o_job
);

endmodule
