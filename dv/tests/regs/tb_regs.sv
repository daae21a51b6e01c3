// Bench top: nh_regs_tdesc on its own ports and a whole nh_regs beside it
module tb_regs
  import nh_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // nh_regs_tdesc
    input  logic                         i_commit_valid,
    input  logic                         i_commit_disable,
    input  logic        [   TABLE_W-1:0] i_commit_table,
    input  table_desc_t                  i_commit_desc,
    output logic                         o_commit_done,
    output logic                         o_commit_ok,
    output logic                         o_commit_pulse,
    output logic        [   TABLE_W-1:0] o_commit_pulse_table,
    input  logic                         i_req_valid,
    output logic                         o_req_ready,
    input  logic        [   TABLE_W-1:0] i_req_table,
    output logic                         o_rsp_valid,
    output tdesc_rsp_t                   o_rsp,
    output logic        [NUM_TABLES-1:0] o_valid_bits,
    input  logic                         i_bad_valid,
    input  logic        [   TABLE_W-1:0] i_bad_table,
    output logic        [NUM_TABLES-1:0] o_bad_bits,
    output ecc_count_t                   o_ecc_count,
    input  logic                         i_inject_arm,
    input  logic                         i_inject_double,
    input  logic        [          10:0] i_inject_bit,
    output logic                         o_inject_done,

    // nh_regs
    input  logic                             i_s_axil_awvalid,
    output logic                             o_s_axil_awready,
    input  logic          [ AXIL_ADDR_W-1:0] i_s_axil_awaddr,
    input  logic                             i_s_axil_wvalid,
    output logic                             o_s_axil_wready,
    input  logic          [ AXIL_DATA_W-1:0] i_s_axil_wdata,
    input  logic          [             3:0] i_s_axil_wstrb,
    output logic                             o_s_axil_bvalid,
    input  logic                             i_s_axil_bready,
    output logic          [             1:0] o_s_axil_bresp,
    input  logic                             i_s_axil_arvalid,
    output logic                             o_s_axil_arready,
    input  logic          [ AXIL_ADDR_W-1:0] i_s_axil_araddr,
    output logic                             o_s_axil_rvalid,
    input  logic                             i_s_axil_rready,
    output logic          [ AXIL_DATA_W-1:0] o_s_axil_rdata,
    output logic          [             1:0] o_s_axil_rresp,
    output queue_cfg_t    [  NUM_QUEUES-1:0] o_queue_cfg,
    output logic          [  NUM_QUEUES-1:0] o_queue_abort,
    output logic          [  NUM_QUEUES-1:0] o_queue_reset,
    output logic          [  NUM_QUEUES-1:0] o_ways_write,
    output logic                             o_commit_valid,
    output logic          [     TABLE_W-1:0] o_commit_table,
    input  logic                             i_tdesc_req_valid,
    output logic                             o_tdesc_req_ready,
    input  logic          [     TABLE_W-1:0] i_tdesc_req_table,
    output logic                             o_tdesc_rsp_valid,
    output tdesc_rsp_t                       o_tdesc_rsp,
    input  logic                             i_table_bad_valid,
    input  logic          [     TABLE_W-1:0] i_table_bad_table,
    output ecc_inject_t                      o_ecc_inject,
    input  logic                             i_cache_ready,
    input  logic                             i_pf_busy,
    input  pf_count_t                        i_pf_count,
    input  logic          [NUM_ERR_SRCS-1:0] i_err_valid,
    output logic          [NUM_ERR_SRCS-1:0] o_err_ready,
    input  err_event_t    [NUM_ERR_SRCS-1:0] i_err_event,
    input  ecc_count_t    [    NUM_RAMS-1:0] i_ecc_count,
    input  lookup_count_t [ CACHE_BANKS-1:0] i_lookup_count,
    input  logic                             i_checks_off
);

  queue_status_t [    NUM_QUEUES-1:0]             queue_status;
  logic          [        WDOG_W-1:0]             wdog_ctrl;
  logic          [NUM_READ_PORTS-1:0][WDOG_W-1:0] wdog_read;
  logic          [        WDOG_W-1:0]             wdog_out;
  logic          [    NUM_QUEUES-1:0]             irq;

  assign queue_status = '0;

  nh_regs_tdesc u_tdesc (
      .i_clk,
      .i_rst_n,
      .i_commit_valid,
      .i_commit_disable,
      .i_commit_table,
      .i_commit_desc,
      .o_commit_done,
      .o_commit_ok,
      .o_commit_pulse,
      .o_commit_pulse_table,
      .i_req_valid,
      .o_req_ready,
      .i_req_table,
      .o_rsp_valid,
      .o_rsp,
      .o_valid_bits,
      .i_bad_valid,
      .i_bad_table,
      .o_bad_bits,
      .o_ecc_count,
      .i_inject_arm,
      .i_inject_double,
      .i_inject_bit,
      .o_inject_done
  );

  nh_regs u_regs (
      .i_clk,
      .i_rst_n,
      .i_s_axil_awvalid,
      .o_s_axil_awready,
      .i_s_axil_awaddr,
      .i_s_axil_awprot  (3'b000),
      .i_s_axil_wvalid,
      .o_s_axil_wready,
      .i_s_axil_wdata,
      .i_s_axil_wstrb,
      .o_s_axil_bvalid,
      .i_s_axil_bready,
      .o_s_axil_bresp,
      .i_s_axil_arvalid,
      .o_s_axil_arready,
      .i_s_axil_araddr,
      .i_s_axil_arprot  (3'b000),
      .o_s_axil_rvalid,
      .i_s_axil_rready,
      .o_s_axil_rdata,
      .o_s_axil_rresp,
      .o_queue_cfg,
      .o_queue_abort,
      .o_queue_reset,
      .i_queue_status   (queue_status),
      .i_cpl_event      ('0),
      .o_ways_write,
      .o_commit_valid,
      .o_commit_table,
      .i_tdesc_req_valid,
      .o_tdesc_req_ready,
      .i_tdesc_req_table,
      .o_tdesc_rsp_valid,
      .o_tdesc_rsp,
      .i_table_bad_valid,
      .i_table_bad_table,
      .o_wdog_ctrl      (wdog_ctrl),
      .o_wdog_read      (wdog_read),
      .o_wdog_out       (wdog_out),
      .i_err_valid,
      .o_err_ready,
      .i_err_event,
      .i_ecc_count,
      .o_ecc_inject,
      .i_ecc_inject_done('0),
      .i_cache_ready,
      .i_pf_busy,
      .i_lookup_count,
      .i_pf_count,
      .o_irq            (irq)
  );

  // The counter tests load a counter register from the testbench, which the
  // counter's own step checks would report as a wrong step
  always_ff @(posedge i_clk) begin
    if (i_checks_off) begin
      $assertoff;
    end else begin
      $asserton;
    end
  end

  logic unused_tb;
  assign unused_tb = ^{wdog_ctrl, wdog_read, wdog_out, irq};

endmodule
