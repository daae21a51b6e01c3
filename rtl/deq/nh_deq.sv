module nh_deq
  import nh_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Jobs
    input job_ctx_t [NUM_JOB_SLOTS-1:0] i_job_ctx,

    // Row metadata
    input  logic      i_meta_valid,
    output logic      o_meta_ready,
    input  row_meta_t i_meta,

    // ROB
    input  logic    [ ROB_SLOTS-1:0]               i_slot_filled,
    output logic                                   o_rd_valid,
    output logic    [ROB_SLOT_W-1:0]               o_rd_slot,
    input  logic                                   i_rd_valid,
    input  logic    [           1:0][SECTOR_W-1:0] i_rd_data,
    input  rd_err_e [           1:0]               i_rd_err,
    input  logic    [           1:0]               i_rd_ecc_double,
    output logic    [           1:0]               o_release_count,

    // Lane beats
    output logic       o_beat_valid,
    input  logic       i_beat_ready,
    output lane_beat_t o_beat,

    // Errors
    output logic       o_err_valid,
    input  logic       i_err_ready,
    output err_event_t o_err_event
);

endmodule
