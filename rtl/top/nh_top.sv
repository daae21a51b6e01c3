// Nuthatch-SLS top level: the twelve units connected by name
module nh_top
  import nh_pkg::*;
  import nh_cache_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Register slave (AXI4-Lite)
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

    // Control master (AXI4)
    output logic                   o_m_ctrl_awvalid,
    input  logic                   i_m_ctrl_awready,
    output logic [  CTRL_ID_W-1:0] o_m_ctrl_awid,
    output logic [     ADDR_W-1:0] o_m_ctrl_awaddr,
    output logic [            7:0] o_m_ctrl_awlen,
    output logic [            2:0] o_m_ctrl_awsize,
    output logic [            1:0] o_m_ctrl_awburst,
    output logic [            3:0] o_m_ctrl_awcache,
    output logic [            2:0] o_m_ctrl_awprot,
    output logic                   o_m_ctrl_wvalid,
    input  logic                   i_m_ctrl_wready,
    output logic [CTRL_DATA_W-1:0] o_m_ctrl_wdata,
    output logic [CTRL_STRB_W-1:0] o_m_ctrl_wstrb,
    output logic                   o_m_ctrl_wlast,
    input  logic                   i_m_ctrl_bvalid,
    output logic                   o_m_ctrl_bready,
    input  logic [  CTRL_ID_W-1:0] i_m_ctrl_bid,
    input  logic [            1:0] i_m_ctrl_bresp,
    output logic                   o_m_ctrl_arvalid,
    input  logic                   i_m_ctrl_arready,
    output logic [  CTRL_ID_W-1:0] o_m_ctrl_arid,
    output logic [     ADDR_W-1:0] o_m_ctrl_araddr,
    output logic [            7:0] o_m_ctrl_arlen,
    output logic [            2:0] o_m_ctrl_arsize,
    output logic [            1:0] o_m_ctrl_arburst,
    output logic [            3:0] o_m_ctrl_arcache,
    output logic [            2:0] o_m_ctrl_arprot,
    input  logic                   i_m_ctrl_rvalid,
    output logic                   o_m_ctrl_rready,
    input  logic [  CTRL_ID_W-1:0] i_m_ctrl_rid,
    input  logic [CTRL_DATA_W-1:0] i_m_ctrl_rdata,
    input  logic [            1:0] i_m_ctrl_rresp,
    input  logic                   i_m_ctrl_rlast,

    // Read port 0 (AXI4 AR and R)
    output logic                   o_m_rd0_arvalid,
    input  logic                   i_m_rd0_arready,
    output logic [  READ_ID_W-1:0] o_m_rd0_arid,
    output logic [     ADDR_W-1:0] o_m_rd0_araddr,
    output logic [            7:0] o_m_rd0_arlen,
    output logic [            2:0] o_m_rd0_arsize,
    output logic [            1:0] o_m_rd0_arburst,
    output logic [            3:0] o_m_rd0_arcache,
    output logic [            2:0] o_m_rd0_arprot,
    input  logic                   i_m_rd0_rvalid,
    output logic                   o_m_rd0_rready,
    input  logic [  READ_ID_W-1:0] i_m_rd0_rid,
    input  logic [READ_DATA_W-1:0] i_m_rd0_rdata,
    input  logic [            1:0] i_m_rd0_rresp,
    input  logic                   i_m_rd0_rlast,

    // Read port 1 (AXI4 AR and R)
    output logic                   o_m_rd1_arvalid,
    input  logic                   i_m_rd1_arready,
    output logic [  READ_ID_W-1:0] o_m_rd1_arid,
    output logic [     ADDR_W-1:0] o_m_rd1_araddr,
    output logic [            7:0] o_m_rd1_arlen,
    output logic [            2:0] o_m_rd1_arsize,
    output logic [            1:0] o_m_rd1_arburst,
    output logic [            3:0] o_m_rd1_arcache,
    output logic [            2:0] o_m_rd1_arprot,
    input  logic                   i_m_rd1_rvalid,
    output logic                   o_m_rd1_rready,
    input  logic [  READ_ID_W-1:0] i_m_rd1_rid,
    input  logic [READ_DATA_W-1:0] i_m_rd1_rdata,
    input  logic [            1:0] i_m_rd1_rresp,
    input  logic                   i_m_rd1_rlast,

    // Output write master (AXI4 AW, W and B)
    output logic                  o_m_out_awvalid,
    input  logic                  i_m_out_awready,
    output logic [  OUT_ID_W-1:0] o_m_out_awid,
    output logic [    ADDR_W-1:0] o_m_out_awaddr,
    output logic [           7:0] o_m_out_awlen,
    output logic [           2:0] o_m_out_awsize,
    output logic [           1:0] o_m_out_awburst,
    output logic [           3:0] o_m_out_awcache,
    output logic [           2:0] o_m_out_awprot,
    output logic                  o_m_out_wvalid,
    input  logic                  i_m_out_wready,
    output logic [OUT_DATA_W-1:0] o_m_out_wdata,
    output logic [OUT_STRB_W-1:0] o_m_out_wstrb,
    output logic                  o_m_out_wlast,
    input  logic                  i_m_out_bvalid,
    output logic                  o_m_out_bready,
    input  logic [  OUT_ID_W-1:0] i_m_out_bid,
    input  logic [           1:0] i_m_out_bresp,

    // Output stream (AXI4-Stream)
    output logic                  o_m_axis_tvalid,
    input  logic                  i_m_axis_tready,
    output logic [OUT_DATA_W-1:0] o_m_axis_tdata,
    output logic [OUT_STRB_W-1:0] o_m_axis_tkeep,
    output logic                  o_m_axis_tlast,
    output logic [   TUSER_W-1:0] o_m_axis_tuser,

    // Interrupts, one per queue
    output logic [NUM_QUEUES-1:0] o_irq
);

  // Job slots and dispatch
  job_ctx_t [NUM_JOB_SLOTS-1:0] job_ctx;
  logic job_start_valid;
  logic [JOB_SLOT_W-1:0] job_start_slot;
  logic dispatch_valid;
  logic dispatch_ready;
  dispatch_t dispatch;
  logic abort_valid;
  logic [JOB_SLOT_W-1:0] abort_slot;

  // Queue registers
  queue_cfg_t [NUM_QUEUES-1:0] queue_cfg;
  logic [NUM_QUEUES-1:0] queue_abort;
  logic [NUM_QUEUES-1:0] queue_reset;
  queue_status_t [NUM_QUEUES-1:0] queue_status;
  logic [NUM_QUEUES-1:0] cpl_event;

  // Table descriptor lookup
  logic tdesc_req_valid;
  logic tdesc_req_ready;
  logic [TABLE_W-1:0] tdesc_req_table;
  logic tdesc_rsp_valid;
  tdesc_rsp_t tdesc_rsp;
  logic table_bad_valid;
  logic [TABLE_W-1:0] table_bad_table;

  // Watchdog limits
  logic [WDOG_W-1:0] wdog_ctrl;
  logic [NUM_READ_PORTS-1:0][WDOG_W-1:0] wdog_read;
  logic [WDOG_W-1:0] wdog_out;

  // Control reads of nh_csr
  logic ctrl_rd_req_valid;
  logic ctrl_rd_req_ready;
  ctrl_rd_req_t ctrl_rd_req;
  logic ctrl_rd_rsp_valid;
  ctrl_rd_rsp_t ctrl_rd_rsp;

  // Job outcome
  job_end_t [NUM_JOB_SLOTS-1:0] csr_job_end;
  logic [NUM_JOB_SLOTS-1:0][COUNT_W-1:0] agen_skipped;
  fin_job_t [NUM_JOB_SLOTS-1:0] fin_job;
  logic job_done_valid;
  job_done_t job_done;

  // Invalidate
  logic inv_valid;
  logic inv_ready;
  inv_req_t inv;
  logic inv_done;
  logic cache_init_done;

  // Tokens and row metadata
  logic token_valid;
  logic token_ready;
  token_t token;
  logic meta_valid;
  logic meta_ready;
  row_meta_t meta;

  // ROB
  logic [1:0] rob_alloc_count;
  logic [ROB_SLOT_W-1:0] rob_alloc_slot;
  logic [ROB_SLOT_W:0] rob_free_count;
  logic [3:0] rob_wr_valid;
  logic [3:0] rob_wr_ready;
  rob_write_t [3:0] rob_wr;
  logic [ROB_SLOTS-1:0] rob_slot_filled;
  logic rob_rd_req_valid;
  logic [ROB_SLOT_W-1:0] rob_rd_req_slot;
  logic rob_rd_req_pair;
  logic rob_rd_valid;
  logic [1:0][SECTOR_W-1:0] rob_rd_data;
  rd_err_e [1:0] rob_rd_err;
  logic [1:0] rob_rd_ecc_double;
  logic [1:0] rob_release_count;

  // Sector requests
  logic [CACHE_BANKS-1:0] req_valid;
  logic [CACHE_BANKS-1:0] req_ready;
  sector_req_t [CACHE_BANKS-1:0] req;
  lookup_count_t [CACHE_BANKS-1:0] lookup_count;

  // Read ports as arrays
  logic [NUM_READ_PORTS-1:0] rd_arvalid;
  logic [NUM_READ_PORTS-1:0] rd_arready;
  logic [NUM_READ_PORTS-1:0][READ_ID_W-1:0] rd_arid;
  logic [NUM_READ_PORTS-1:0][ADDR_W-1:0] rd_araddr;
  logic [NUM_READ_PORTS-1:0] rd_rvalid;
  logic [NUM_READ_PORTS-1:0] rd_rready;
  logic [NUM_READ_PORTS-1:0][READ_ID_W-1:0] rd_rid;
  logic [NUM_READ_PORTS-1:0][READ_DATA_W-1:0] rd_rdata;
  logic [NUM_READ_PORTS-1:0][1:0] rd_rresp;
  logic [NUM_READ_PORTS-1:0] rd_rlast;

  // Between nh_cache and nh_mshr
  logic [CACHE_BANKS-1:0] alloc_ok;
  logic [CACHE_BANKS-1:0][MSHR_W-1:0] alloc_idx;
  logic [CACHE_BANKS-1:0] alloc_take;
  logic [CACHE_BANKS-1:0] alloc_valid;
  mshr_alloc_t [CACHE_BANKS-1:0] alloc;
  logic [CACHE_BANKS-1:0] refetch_ahead;
  logic [CACHE_BANKS-1:0][SECTOR_ADDR_W-1:0] refetch_ahead_sector;
  logic [CACHE_BANKS-1:0] merge_valid;
  mshr_merge_t [CACHE_BANKS-1:0] merge;
  logic [CACHE_BANKS-1:0] merge_ok;
  logic [CACHE_BANKS-1:0] tagop_valid;
  logic [CACHE_BANKS-1:0] tagop_ready;
  tag_op_t [CACHE_BANKS-1:0] tagop;
  logic [CACHE_BANKS-1:0] tagop_done;
  logic [CACHE_BANKS-1:0][MSHR_W-1:0] tagop_done_mshr;
  logic [NUM_READ_PORTS-1:0] fill_wr_valid;
  logic [NUM_READ_PORTS-1:0] fill_wr_ready;
  fill_write_t [NUM_READ_PORTS-1:0] fill_wr;
  logic [CACHE_BANKS*HALVES-1:0] landed_valid;
  logic [CACHE_BANKS*HALVES-1:0][MSHR_W-1:0] landed_mshr;

  // Back end
  logic beat_valid;
  logic beat_ready;
  lane_beat_t beat;
  logic final_valid;
  logic final_ready;
  final_beat_t final_beat;
  logic upd_valid;
  logic upd_ready;
  final_beat_t upd_beat;
  logic out_valid;
  logic out_ready;
  out_beat_t out_beat;

  // Prefetch commands and drops
  logic pf_cmd_valid;
  pf_cmd_t pf_cmd;
  logic [NUM_QUEUES-1:0] pf_drop_queue;
  logic [NUM_QUEUES-1:0] ways_write;
  logic commit_valid;
  logic [TABLE_W-1:0] commit_table;
  pf_count_t pf_count;
  logic pf_busy;

  // Prefetch list reads
  logic list_req_valid;
  logic list_req_ready;
  ctrl_rd_req_t list_req;
  logic list_rsp_valid;
  ctrl_rd_rsp_t list_rsp;

  // Hint rows and sectors
  logic pf_running;
  pf_ctx_t pf_ctx;
  logic hint_row_valid;
  logic hint_row_ready;
  hint_row_t hint_row;
  logic hint_flush;
  hint_acct_t hint_acct;
  logic agen_hint_busy;
  logic [CACHE_BANKS-1:0] hint_valid;
  logic [CACHE_BANKS-1:0] hint_ready;
  hint_req_t [CACHE_BANKS-1:0] hint;
  logic [CACHE_BANKS-1:0] hint_outcome_valid;
  hint_outcome_t [CACHE_BANKS-1:0] hint_outcome;
  logic [MSHR_W:0] mshr_free;
  logic [PF_END_W-1:0] hint_end;

  // Errors and ECC
  logic [NUM_ERR_SRCS-1:0] err_valid;
  logic [NUM_ERR_SRCS-1:0] err_ready;
  err_event_t [NUM_ERR_SRCS-1:0] err_event;
  ecc_count_t [NUM_RAMS-1:0] ecc_count;
  ecc_inject_t ecc_inject;
  logic [NUM_RAMS-1:0] ecc_inject_done;

  // Fixed AXI attributes
  assign o_m_ctrl_awcache = 4'b0011;
  assign o_m_ctrl_awprot = 3'b000;
  assign o_m_ctrl_arcache = 4'b0011;
  assign o_m_ctrl_arprot = 3'b000;
  assign o_m_rd0_arlen = 8'd0;
  assign o_m_rd0_arsize = 3'd6;
  assign o_m_rd0_arburst = 2'b01;
  assign o_m_rd0_arcache = 4'b0011;
  assign o_m_rd0_arprot = 3'b000;
  assign o_m_rd1_arlen = 8'd0;
  assign o_m_rd1_arsize = 3'd6;
  assign o_m_rd1_arburst = 2'b01;
  assign o_m_rd1_arcache = 4'b0011;
  assign o_m_rd1_arprot = 3'b000;
  assign o_m_out_awcache = 4'b0011;
  assign o_m_out_awprot = 3'b000;

  // nh_regs counts its own two RAMs
  assign ecc_count[RAM_DESC] = '0;
  assign ecc_count[RAM_ERRLOG] = '0;
  assign ecc_inject_done[RAM_DESC] = 1'b0;
  assign ecc_inject_done[RAM_ERRLOG] = 1'b0;

  // Read port names
  assign o_m_rd0_arvalid = rd_arvalid[0];
  assign o_m_rd0_arid = rd_arid[0];
  assign o_m_rd0_araddr = rd_araddr[0];
  assign o_m_rd0_rready = rd_rready[0];
  assign o_m_rd1_arvalid = rd_arvalid[1];
  assign o_m_rd1_arid = rd_arid[1];
  assign o_m_rd1_araddr = rd_araddr[1];
  assign o_m_rd1_rready = rd_rready[1];
  assign rd_arready = {i_m_rd1_arready, i_m_rd0_arready};
  assign rd_rvalid = {i_m_rd1_rvalid, i_m_rd0_rvalid};
  assign rd_rid = {i_m_rd1_rid, i_m_rd0_rid};
  assign rd_rdata = {i_m_rd1_rdata, i_m_rd0_rdata};
  assign rd_rresp = {i_m_rd1_rresp, i_m_rd0_rresp};
  assign rd_rlast = {i_m_rd1_rlast, i_m_rd0_rlast};


  nh_regs u_regs (
      .i_clk,
      .i_rst_n,
      .i_s_axil_awvalid,
      .o_s_axil_awready,
      .i_s_axil_awaddr,
      .i_s_axil_awprot,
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
      .i_s_axil_arprot,
      .o_s_axil_rvalid,
      .i_s_axil_rready,
      .o_s_axil_rdata,
      .o_s_axil_rresp,
      .o_queue_cfg(queue_cfg),
      .o_queue_abort(queue_abort),
      .o_queue_reset(queue_reset),
      .i_queue_status(queue_status),
      .i_cpl_event(cpl_event),
      .i_tdesc_req_valid(tdesc_req_valid),
      .o_tdesc_req_ready(tdesc_req_ready),
      .i_tdesc_req_table(tdesc_req_table),
      .o_tdesc_rsp_valid(tdesc_rsp_valid),
      .o_tdesc_rsp(tdesc_rsp),
      .i_table_bad_valid(table_bad_valid),
      .i_table_bad_table(table_bad_table),
      .o_wdog_ctrl(wdog_ctrl),
      .o_wdog_read(wdog_read),
      .o_wdog_out(wdog_out),
      .i_err_valid(err_valid),
      .o_err_ready(err_ready),
      .i_err_event(err_event),
      .i_ecc_count(ecc_count),
      .o_ecc_inject(ecc_inject),
      .i_ecc_inject_done(ecc_inject_done),
      .i_cache_ready(cache_init_done),
      .i_lookup_count(lookup_count),
      .o_ways_write(ways_write),
      .o_commit_valid(commit_valid),
      .o_commit_table(commit_table),
      .i_pf_count(pf_count),
      .i_pf_busy(pf_busy),
      .o_irq
  );

  nh_qmgr u_qmgr (
      .i_clk,
      .i_rst_n,
      .o_m_ctrl_awvalid,
      .i_m_ctrl_awready,
      .o_m_ctrl_awid,
      .o_m_ctrl_awaddr,
      .o_m_ctrl_awlen,
      .o_m_ctrl_awsize,
      .o_m_ctrl_awburst,
      .o_m_ctrl_wvalid,
      .i_m_ctrl_wready,
      .o_m_ctrl_wdata,
      .o_m_ctrl_wstrb,
      .o_m_ctrl_wlast,
      .i_m_ctrl_bvalid,
      .o_m_ctrl_bready,
      .i_m_ctrl_bid,
      .i_m_ctrl_bresp,
      .o_m_ctrl_arvalid,
      .i_m_ctrl_arready,
      .o_m_ctrl_arid,
      .o_m_ctrl_araddr,
      .o_m_ctrl_arlen,
      .o_m_ctrl_arsize,
      .o_m_ctrl_arburst,
      .i_m_ctrl_rvalid,
      .o_m_ctrl_rready,
      .i_m_ctrl_rid,
      .i_m_ctrl_rdata,
      .i_m_ctrl_rresp,
      .i_m_ctrl_rlast,
      .i_queue_cfg(queue_cfg),
      .i_queue_abort(queue_abort),
      .i_queue_reset(queue_reset),
      .o_queue_status(queue_status),
      .o_cpl_event(cpl_event),
      .i_wdog_ctrl(wdog_ctrl),
      .o_tdesc_req_valid(tdesc_req_valid),
      .i_tdesc_req_ready(tdesc_req_ready),
      .o_tdesc_req_table(tdesc_req_table),
      .i_tdesc_rsp_valid(tdesc_rsp_valid),
      .i_tdesc_rsp(tdesc_rsp),
      .o_job_ctx(job_ctx),
      .o_job_start_valid(job_start_valid),
      .o_job_start_slot(job_start_slot),
      .o_dispatch_valid(dispatch_valid),
      .i_dispatch_ready(dispatch_ready),
      .o_dispatch(dispatch),
      .o_abort_valid(abort_valid),
      .o_abort_slot(abort_slot),
      .i_ctrl_rd_req_valid(ctrl_rd_req_valid),
      .o_ctrl_rd_req_ready(ctrl_rd_req_ready),
      .i_ctrl_rd_req(ctrl_rd_req),
      .o_ctrl_rd_rsp_valid(ctrl_rd_rsp_valid),
      .o_ctrl_rd_rsp(ctrl_rd_rsp),
      .i_csr_job_end(csr_job_end),
      .i_agen_skipped(agen_skipped),
      .i_fin_job(fin_job),
      .i_job_done_valid(job_done_valid),
      .i_job_done(job_done),
      .o_inv_valid(inv_valid),
      .i_inv_ready(inv_ready),
      .o_inv(inv),
      .i_inv_done(inv_done),
      .o_table_bad_valid(table_bad_valid),
      .o_table_bad_table(table_bad_table),
      .i_ways_write(ways_write),
      .i_commit_valid(commit_valid),
      .i_commit_table(commit_table),
      .o_pf_cmd_valid(pf_cmd_valid),
      .o_pf_cmd(pf_cmd),
      .o_pf_drop_queue(pf_drop_queue),
      .i_list_req_valid(list_req_valid),
      .o_list_req_ready(list_req_ready),
      .i_list_req(list_req),
      .o_list_rsp_valid(list_rsp_valid),
      .o_list_rsp(list_rsp),
      .o_err_valid(err_valid[SRC_QMGR]),
      .i_err_ready(err_ready[SRC_QMGR]),
      .o_err_event(err_event[SRC_QMGR])
  );

  nh_csr u_csr (
      .i_clk,
      .i_rst_n,
      .i_job_ctx(job_ctx),
      .i_dispatch_valid(dispatch_valid),
      .o_dispatch_ready(dispatch_ready),
      .i_dispatch(dispatch),
      .i_abort_valid(abort_valid),
      .i_abort_slot(abort_slot),
      .o_ctrl_rd_req_valid(ctrl_rd_req_valid),
      .i_ctrl_rd_req_ready(ctrl_rd_req_ready),
      .o_ctrl_rd_req(ctrl_rd_req),
      .i_ctrl_rd_rsp_valid(ctrl_rd_rsp_valid),
      .i_ctrl_rd_rsp(ctrl_rd_rsp),
      .o_token_valid(token_valid),
      .i_token_ready(token_ready),
      .o_token(token),
      .o_job_end(csr_job_end),
      .o_err_valid(err_valid[SRC_CSR]),
      .i_err_ready(err_ready[SRC_CSR]),
      .o_err_event(err_event[SRC_CSR]),
      .o_ecc_count(ecc_count[RAM_CSRBUF]),
      .i_ecc_inject(ecc_inject),
      .o_ecc_inject_done(ecc_inject_done[RAM_CSRBUF])
  );

  nh_agen u_agen (
      .i_clk,
      .i_rst_n,
      .i_job_ctx(job_ctx),
      .i_job_start_valid(job_start_valid),
      .i_job_start_slot(job_start_slot),
      .i_token_valid(token_valid),
      .o_token_ready(token_ready),
      .i_token(token),
      .o_rob_alloc_count(rob_alloc_count),
      .i_rob_alloc_slot(rob_alloc_slot),
      .i_rob_free_count(rob_free_count),
      .o_req_valid(req_valid),
      .i_req_ready(req_ready),
      .o_req(req),
      .o_meta_valid(meta_valid),
      .i_meta_ready(meta_ready),
      .o_meta(meta),
      .o_job_skipped(agen_skipped),
      .i_pf_running(pf_running),
      .i_pf_ctx(pf_ctx),
      .i_hint_row_valid(hint_row_valid),
      .o_hint_row_ready(hint_row_ready),
      .i_hint_row(hint_row),
      .i_hint_flush(hint_flush),
      .o_hint_valid(hint_valid),
      .i_hint_ready(hint_ready),
      .o_hint(hint),
      .o_hint_acct(hint_acct),
      .o_hint_busy(agen_hint_busy),
      .o_err_valid(err_valid[SRC_AGEN]),
      .i_err_ready(err_ready[SRC_AGEN]),
      .o_err_event(err_event[SRC_AGEN]),
      .o_ecc_count(ecc_count[RAM_META]),
      .i_ecc_inject(ecc_inject),
      .o_ecc_inject_done(ecc_inject_done[RAM_META])
  );

  nh_cache u_cache (
      .i_clk,
      .i_rst_n,
      .i_req_valid(req_valid),
      .o_req_ready(req_ready),
      .i_req(req),
      .o_hit_valid(rob_wr_valid[1:0]),
      .i_hit_ready(rob_wr_ready[1:0]),
      .o_hit(rob_wr[1:0]),
      .i_inv_valid(inv_valid),
      .o_inv_ready(inv_ready),
      .i_inv(inv),
      .o_inv_done(inv_done),
      .o_init_done(cache_init_done),
      .o_lookup_count(lookup_count),
      .i_hint_valid(hint_valid),
      .o_hint_ready(hint_ready),
      .i_hint(hint),
      .o_hint_outcome_valid(hint_outcome_valid),
      .o_hint_outcome(hint_outcome),
      .i_mshr_free(mshr_free),
      .i_alloc_ok(alloc_ok),
      .i_alloc_idx(alloc_idx),
      .o_alloc_take(alloc_take),
      .o_alloc_valid(alloc_valid),
      .o_alloc(alloc),
      .o_refetch_ahead(refetch_ahead),
      .o_refetch_ahead_sector(refetch_ahead_sector),
      .o_merge_valid(merge_valid),
      .o_merge(merge),
      .i_merge_ok(merge_ok),
      .i_tagop_valid(tagop_valid),
      .o_tagop_ready(tagop_ready),
      .i_tagop(tagop),
      .o_tagop_done(tagop_done),
      .o_tagop_done_mshr(tagop_done_mshr),
      .i_fill_wr_valid(fill_wr_valid),
      .o_fill_wr_ready(fill_wr_ready),
      .i_fill_wr(fill_wr),
      .o_landed_valid(landed_valid),
      .o_landed_mshr(landed_mshr),
      .o_err_valid(err_valid[SRC_CACHE]),
      .i_err_ready(err_ready[SRC_CACHE]),
      .o_err_event(err_event[SRC_CACHE]),
      .o_ecc_count_tag(ecc_count[RAM_TAG]),
      .o_ecc_count_lru(ecc_count[RAM_LRU]),
      .o_ecc_count_data(ecc_count[RAM_DATA]),
      .i_ecc_inject(ecc_inject),
      .o_ecc_inject_done({
        ecc_inject_done[RAM_DATA], ecc_inject_done[RAM_LRU], ecc_inject_done[RAM_TAG]
      })
  );

  nh_mshr u_mshr (
      .i_clk,
      .i_rst_n,
      .o_m_rd_arvalid(rd_arvalid),
      .i_m_rd_arready(rd_arready),
      .o_m_rd_arid(rd_arid),
      .o_m_rd_araddr(rd_araddr),
      .i_m_rd_rvalid(rd_rvalid),
      .o_m_rd_rready(rd_rready),
      .i_m_rd_rid(rd_rid),
      .i_m_rd_rdata(rd_rdata),
      .i_m_rd_rresp(rd_rresp),
      .i_m_rd_rlast(rd_rlast),
      .i_wdog_read(wdog_read),
      .o_fill_valid(rob_wr_valid[3:2]),
      .i_fill_ready(rob_wr_ready[3:2]),
      .o_fill(rob_wr[3:2]),
      .o_alloc_ok(alloc_ok),
      .o_alloc_idx(alloc_idx),
      .i_alloc_take(alloc_take),
      .i_alloc_valid(alloc_valid),
      .i_alloc(alloc),
      .i_refetch_ahead(refetch_ahead),
      .i_refetch_ahead_sector(refetch_ahead_sector),
      .i_merge_valid(merge_valid),
      .i_merge(merge),
      .o_merge_ok(merge_ok),
      .o_tagop_valid(tagop_valid),
      .i_tagop_ready(tagop_ready),
      .o_tagop(tagop),
      .i_tagop_done(tagop_done),
      .i_tagop_done_mshr(tagop_done_mshr),
      .o_fill_wr_valid(fill_wr_valid),
      .i_fill_wr_ready(fill_wr_ready),
      .o_fill_wr(fill_wr),
      .i_landed_valid(landed_valid),
      .i_landed_mshr(landed_mshr),
      .i_pf_ctx(pf_ctx),
      .o_free_count(mshr_free),
      .o_hint_end(hint_end),
      .o_err_valid(err_valid[SRC_MSHR]),
      .i_err_ready(err_ready[SRC_MSHR]),
      .o_err_event(err_event[SRC_MSHR])
  );

  nh_pf u_pf (
      .i_clk,
      .i_rst_n,
      .i_cmd_valid(pf_cmd_valid),
      .i_cmd(pf_cmd),
      .i_drop_queue(pf_drop_queue),
      .i_ways_write(ways_write),
      .i_commit_valid(commit_valid),
      .i_commit_table(commit_table),
      .o_list_req_valid(list_req_valid),
      .i_list_req_ready(list_req_ready),
      .o_list_req(list_req),
      .i_list_rsp_valid(list_rsp_valid),
      .i_list_rsp(list_rsp),
      .o_row_valid(hint_row_valid),
      .i_row_ready(hint_row_ready),
      .o_row(hint_row),
      .o_running(pf_running),
      .o_ctx(pf_ctx),
      .o_flush(hint_flush),
      .i_acct(hint_acct),
      .i_agen_busy(agen_hint_busy),
      .i_outcome_valid(hint_outcome_valid),
      .i_outcome(hint_outcome),
      .i_mshr_free(mshr_free),
      .i_hint_end(hint_end),
      .o_count(pf_count),
      .o_busy(pf_busy),
      .o_err_valid(err_valid[SRC_PF]),
      .i_err_ready(err_ready[SRC_PF]),
      .o_err_event(err_event[SRC_PF])
  );

  nh_rob u_rob (
      .i_clk,
      .i_rst_n,
      .i_alloc_count(rob_alloc_count),
      .o_alloc_slot(rob_alloc_slot),
      .o_free_count(rob_free_count),
      .i_wr_valid(rob_wr_valid),
      .o_wr_ready(rob_wr_ready),
      .i_wr(rob_wr),
      .o_slot_filled(rob_slot_filled),
      .i_rd_valid(rob_rd_req_valid),
      .i_rd_slot(rob_rd_req_slot),
      .i_rd_pair(rob_rd_req_pair),
      .o_rd_valid(rob_rd_valid),
      .o_rd_data(rob_rd_data),
      .o_rd_err(rob_rd_err),
      .o_rd_ecc_double(rob_rd_ecc_double),
      .i_release_count(rob_release_count),
      .o_ecc_count(ecc_count[RAM_ROB]),
      .i_ecc_inject(ecc_inject),
      .o_ecc_inject_done(ecc_inject_done[RAM_ROB])
  );

  nh_deq u_deq (
      .i_clk,
      .i_rst_n,
      .i_job_ctx(job_ctx),
      .i_meta_valid(meta_valid),
      .o_meta_ready(meta_ready),
      .i_meta(meta),
      .i_slot_filled(rob_slot_filled),
      .o_rd_valid(rob_rd_req_valid),
      .o_rd_slot(rob_rd_req_slot),
      .o_rd_pair(rob_rd_req_pair),
      .i_rd_valid(rob_rd_valid),
      .i_rd_data(rob_rd_data),
      .i_rd_err(rob_rd_err),
      .i_rd_ecc_double(rob_rd_ecc_double),
      .o_release_count(rob_release_count),
      .o_beat_valid(beat_valid),
      .i_beat_ready(beat_ready),
      .o_beat(beat),
      .o_err_valid(err_valid[SRC_DEQ]),
      .i_err_ready(err_ready[SRC_DEQ]),
      .o_err_event(err_event[SRC_DEQ])
  );

  nh_red u_red (
      .i_clk,
      .i_rst_n,
      .i_job_ctx(job_ctx),
      .i_beat_valid(beat_valid),
      .o_beat_ready(beat_ready),
      .i_beat(beat),
      .o_final_valid(final_valid),
      .i_final_ready(final_ready),
      .o_final(final_beat),
      .o_err_valid(err_valid[SRC_RED]),
      .i_err_ready(err_ready[SRC_RED]),
      .o_err_event(err_event[SRC_RED]),
      .o_ecc_count(ecc_count[RAM_ACC]),
      .i_ecc_inject(ecc_inject),
      .o_ecc_inject_done(ecc_inject_done[RAM_ACC])
  );

  nh_upd u_upd (
      .i_clk,
      .i_rst_n,
      .i_job_ctx(job_ctx),
      .i_final_valid(final_valid),
      .o_final_ready(final_ready),
      .i_final(final_beat),
      .o_final_valid(upd_valid),
      .i_final_ready(upd_ready),
      .o_final(upd_beat),
      .o_err_valid(err_valid[SRC_UPD]),
      .i_err_ready(err_ready[SRC_UPD]),
      .o_err_event(err_event[SRC_UPD]),
      .o_ecc_count(ecc_count[RAM_UPD]),
      .i_ecc_inject(ecc_inject),
      .o_ecc_inject_done(ecc_inject_done[RAM_UPD])
  );

  nh_fin u_fin (
      .i_clk,
      .i_rst_n,
      .i_job_ctx(job_ctx),
      .i_job_start_valid(job_start_valid),
      .i_job_start_slot(job_start_slot),
      .i_final_valid(upd_valid),
      .o_final_ready(upd_ready),
      .i_final(upd_beat),
      .o_out_valid(out_valid),
      .i_out_ready(out_ready),
      .o_out(out_beat),
      .o_job(fin_job)
  );

  nh_out u_out (
      .i_clk,
      .i_rst_n,
      .i_job_ctx(job_ctx),
      .i_out_valid(out_valid),
      .o_out_ready(out_ready),
      .i_out(out_beat),
      .o_m_out_awvalid,
      .i_m_out_awready,
      .o_m_out_awid,
      .o_m_out_awaddr,
      .o_m_out_awlen,
      .o_m_out_awsize,
      .o_m_out_awburst,
      .o_m_out_wvalid,
      .i_m_out_wready,
      .o_m_out_wdata,
      .o_m_out_wstrb,
      .o_m_out_wlast,
      .i_m_out_bvalid,
      .o_m_out_bready,
      .i_m_out_bid,
      .i_m_out_bresp,
      .o_m_axis_tvalid,
      .i_m_axis_tready,
      .o_m_axis_tdata,
      .o_m_axis_tkeep,
      .o_m_axis_tlast,
      .o_m_axis_tuser,
      .i_wdog_out(wdog_out),
      .o_job_done_valid(job_done_valid),
      .o_job_done(job_done),
      .o_err_valid(err_valid[SRC_OUT]),
      .i_err_ready(err_ready[SRC_OUT]),
      .o_err_event(err_event[SRC_OUT])
  );

endmodule
