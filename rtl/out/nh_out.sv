module nh_out
  import nh_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Jobs
    input job_ctx_t [NUM_JOB_SLOTS-1:0] i_job_ctx,

    // Output beats
    input  logic      i_out_valid,
    output logic      o_out_ready,
    input  out_beat_t i_out,

    // Output write master
    output logic                  o_m_out_awvalid,
    input  logic                  i_m_out_awready,
    output logic [  OUT_ID_W-1:0] o_m_out_awid,
    output logic [    ADDR_W-1:0] o_m_out_awaddr,
    output logic [           7:0] o_m_out_awlen,
    output logic [           2:0] o_m_out_awsize,
    output logic [           1:0] o_m_out_awburst,
    output logic                  o_m_out_wvalid,
    input  logic                  i_m_out_wready,
    output logic [OUT_DATA_W-1:0] o_m_out_wdata,
    output logic [OUT_STRB_W-1:0] o_m_out_wstrb,
    output logic                  o_m_out_wlast,
    input  logic                  i_m_out_bvalid,
    output logic                  o_m_out_bready,
    input  logic [  OUT_ID_W-1:0] i_m_out_bid,
    input  logic [           1:0] i_m_out_bresp,

    // Output stream
    output logic                  o_m_axis_tvalid,
    input  logic                  i_m_axis_tready,
    output logic [OUT_DATA_W-1:0] o_m_axis_tdata,
    output logic [OUT_STRB_W-1:0] o_m_axis_tkeep,
    output logic                  o_m_axis_tlast,
    output logic [   TUSER_W-1:0] o_m_axis_tuser,

    input logic [WDOG_W-1:0] i_wdog_out,

    // Job done
    output logic      o_job_done_valid,
    output job_done_t o_job_done,

    // Errors
    output logic       o_err_valid,
    input  logic       i_err_ready,
    output err_event_t o_err_event
);

endmodule
