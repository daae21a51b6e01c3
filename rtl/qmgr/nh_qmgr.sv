module nh_qmgr
  import nh_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Control master, write channels (completion records)
    output logic                   o_m_ctrl_awvalid,
    input  logic                   i_m_ctrl_awready,
    output logic [  CTRL_ID_W-1:0] o_m_ctrl_awid,
    output logic [     ADDR_W-1:0] o_m_ctrl_awaddr,
    output logic [            7:0] o_m_ctrl_awlen,
    output logic [            2:0] o_m_ctrl_awsize,
    output logic [            1:0] o_m_ctrl_awburst,
    output logic                   o_m_ctrl_wvalid,
    input  logic                   i_m_ctrl_wready,
    output logic [CTRL_DATA_W-1:0] o_m_ctrl_wdata,
    output logic [CTRL_STRB_W-1:0] o_m_ctrl_wstrb,
    output logic                   o_m_ctrl_wlast,
    input  logic                   i_m_ctrl_bvalid,
    output logic                   o_m_ctrl_bready,
    input  logic [  CTRL_ID_W-1:0] i_m_ctrl_bid,
    input  logic [            1:0] i_m_ctrl_bresp,

    // Control master, read channels (descriptors, offsets, indices, weights)
    output logic                   o_m_ctrl_arvalid,
    input  logic                   i_m_ctrl_arready,
    output logic [  CTRL_ID_W-1:0] o_m_ctrl_arid,
    output logic [     ADDR_W-1:0] o_m_ctrl_araddr,
    output logic [            7:0] o_m_ctrl_arlen,
    output logic [            2:0] o_m_ctrl_arsize,
    output logic [            1:0] o_m_ctrl_arburst,
    input  logic                   i_m_ctrl_rvalid,
    output logic                   o_m_ctrl_rready,
    input  logic [  CTRL_ID_W-1:0] i_m_ctrl_rid,
    input  logic [CTRL_DATA_W-1:0] i_m_ctrl_rdata,
    input  logic [            1:0] i_m_ctrl_rresp,
    input  logic                   i_m_ctrl_rlast,

    // Queue registers
    input  queue_cfg_t    [NUM_QUEUES-1:0] i_queue_cfg,
    input  logic          [NUM_QUEUES-1:0] i_queue_abort,
    input  logic          [NUM_QUEUES-1:0] i_queue_reset,
    output queue_status_t [NUM_QUEUES-1:0] o_queue_status,
    output logic          [NUM_QUEUES-1:0] o_cpl_event,
    input  logic          [    WDOG_W-1:0] i_wdog_ctrl,

    // Table descriptor lookup
    output logic                     o_tdesc_req_valid,
    input  logic                     i_tdesc_req_ready,
    output logic       [TABLE_W-1:0] o_tdesc_req_table,
    input  logic                     i_tdesc_rsp_valid,
    input  tdesc_rsp_t               i_tdesc_rsp,

    // Job slots
    output job_ctx_t [NUM_JOB_SLOTS-1:0] o_job_ctx,
    output logic                         o_job_start_valid,
    output logic     [   JOB_SLOT_W-1:0] o_job_start_slot,

    // Dispatch and abort to nh_csr
    output logic                       o_dispatch_valid,
    input  logic                       i_dispatch_ready,
    output dispatch_t                  o_dispatch,
    output logic                       o_abort_valid,
    output logic      [JOB_SLOT_W-1:0] o_abort_slot,

    // Control reads of nh_csr
    input  logic         i_ctrl_rd_req_valid,
    output logic         o_ctrl_rd_req_ready,
    input  ctrl_rd_req_t i_ctrl_rd_req,
    output logic         o_ctrl_rd_rsp_valid,
    output ctrl_rd_rsp_t o_ctrl_rd_rsp,

    // Job outcome
    input job_end_t  [NUM_JOB_SLOTS-1:0]              i_csr_job_end,
    input logic      [NUM_JOB_SLOTS-1:0][COUNT_W-1:0] i_agen_skipped,
    input fin_job_t  [NUM_JOB_SLOTS-1:0]              i_fin_job,
    input logic                                       i_job_done_valid,
    input job_done_t                                  i_job_done,

    // Cache invalidate
    output logic     o_inv_valid,
    input  logic     i_inv_ready,
    output inv_req_t o_inv,
    input  logic     i_inv_done,

    // Error events
    output logic       o_err_valid,
    input  logic       i_err_ready,
    output err_event_t o_err_event
);

endmodule
