// Update unit of the training path
//
// Final beats of forward jobs pass through in order. The body for training
// entries is not written yet: beats of an UPDATE pass through as well.
module nh_upd
  import nh_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input job_ctx_t [NUM_JOB_SLOTS-1:0] i_job_ctx,

    // Final beats from nh_red
    input  logic        i_final_valid,
    output logic        o_final_ready,
    input  final_beat_t i_final,

    // Final beats and training rows to nh_fin
    output logic        o_final_valid,
    input  logic        i_final_ready,
    output final_beat_t o_final,

    // Errors and ECC of the update buffer
    output logic        o_err_valid,
    input  logic        i_err_ready,
    output err_event_t  o_err_event,
    output ecc_count_t  o_ecc_count,
    input  ecc_inject_t i_ecc_inject,
    output logic        o_ecc_inject_done
);

  assign o_final_valid = i_final_valid;
  assign o_final_ready = i_final_ready;
  assign o_final = i_final;

  assign o_err_valid = 1'b0;
  assign o_err_event = '0;
  assign o_ecc_count = '0;
  assign o_ecc_inject_done = 1'b0;

  logic unused;
  assign unused = ^{i_clk, i_rst_n, i_job_ctx, i_err_ready, i_ecc_inject};

endmodule
