module nh_regs
  import nh_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // AXI4-Lite slave
    input  logic                   i_s_axil_awvalid,
    output logic                   o_s_axil_awready,
    input  logic [AXIL_ADDR_W-1:0] i_s_axil_awaddr,
    input  logic [            2:0] i_s_axil_awprot,
    input  logic                   i_s_axil_wvalid,
    output logic                   o_s_axil_wready,
    input  logic [AXIL_DATA_W-1:0] i_s_axil_wdata,
    input  logic [            3:0] i_s_axil_wstrb,
    output logic                   o_s_axil_bvalid,
    input  logic                   i_s_axil_bready,
    output logic [            1:0] o_s_axil_bresp,
    input  logic                   i_s_axil_arvalid,
    output logic                   o_s_axil_arready,
    input  logic [AXIL_ADDR_W-1:0] i_s_axil_araddr,
    input  logic [            2:0] i_s_axil_arprot,
    output logic                   o_s_axil_rvalid,
    input  logic                   i_s_axil_rready,
    output logic [AXIL_DATA_W-1:0] o_s_axil_rdata,
    output logic [            1:0] o_s_axil_rresp,

    // Queues
    output queue_cfg_t    [NUM_QUEUES-1:0] o_queue_cfg,
    output logic          [NUM_QUEUES-1:0] o_queue_abort,
    output logic          [NUM_QUEUES-1:0] o_queue_reset,
    input  queue_status_t [NUM_QUEUES-1:0] i_queue_status,
    input  logic          [NUM_QUEUES-1:0] i_cpl_event,

    // Table descriptor lookup
    input  logic                     i_tdesc_req_valid,
    output logic                     o_tdesc_req_ready,
    input  logic       [TABLE_W-1:0] i_tdesc_req_table,
    output logic                     o_tdesc_rsp_valid,
    output tdesc_rsp_t               o_tdesc_rsp,

    // Watchdog limits
    output logic [WDOG_W-1:0] o_wdog_ctrl,
    output logic [NUM_READ_PORTS-1:0][WDOG_W-1:0] o_wdog_read,
    output logic [WDOG_W-1:0] o_wdog_out,

    // Error events and ECC
    input  logic        [NUM_ERR_SRCS-1:0] i_err_valid,
    output logic        [NUM_ERR_SRCS-1:0] o_err_ready,
    input  err_event_t  [NUM_ERR_SRCS-1:0] i_err_event,
    input  ecc_count_t  [    NUM_RAMS-1:0] i_ecc_count,
    output ecc_inject_t                    o_ecc_inject,
    input  logic        [    NUM_RAMS-1:0] i_ecc_inject_done,

    // Status
    input logic i_cache_ready,

    output logic [NUM_QUEUES-1:0] o_irq
);

endmodule
