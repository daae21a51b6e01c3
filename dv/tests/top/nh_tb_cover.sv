// Cover points of the verification plan, seen on the ports of nh_top only
module nh_tb_cover
  import nh_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Register slave
    input logic       i_s_axil_awvalid,
    input logic       i_s_axil_awready,
    input logic       i_s_axil_wvalid,
    input logic       i_s_axil_bvalid,
    input logic       i_s_axil_bready,
    input logic [1:0] i_s_axil_bresp,
    input logic       i_s_axil_arvalid,
    input logic       i_s_axil_arready,
    input logic       i_s_axil_rvalid,
    input logic       i_s_axil_rready,
    input logic [1:0] i_s_axil_rresp,

    // Control master
    input logic                 i_m_ctrl_awvalid,
    input logic                 i_m_ctrl_awready,
    input logic [CTRL_ID_W-1:0] i_m_ctrl_awid,
    input logic                 i_m_ctrl_bvalid,
    input logic                 i_m_ctrl_bready,
    input logic [CTRL_ID_W-1:0] i_m_ctrl_bid,
    input logic [          1:0] i_m_ctrl_bresp,
    input logic                 i_m_ctrl_arvalid,
    input logic                 i_m_ctrl_arready,
    input logic [CTRL_ID_W-1:0] i_m_ctrl_arid,
    input logic [   ADDR_W-1:0] i_m_ctrl_araddr,
    input logic [          7:0] i_m_ctrl_arlen,
    input logic                 i_m_ctrl_rvalid,
    input logic                 i_m_ctrl_rready,
    input logic [CTRL_ID_W-1:0] i_m_ctrl_rid,
    input logic [          1:0] i_m_ctrl_rresp,
    input logic                 i_m_ctrl_rlast,

    // Read port 0
    input logic                 i_m_rd0_arvalid,
    input logic                 i_m_rd0_arready,
    input logic [READ_ID_W-1:0] i_m_rd0_arid,
    input logic [   ADDR_W-1:0] i_m_rd0_araddr,
    input logic                 i_m_rd0_rvalid,
    input logic                 i_m_rd0_rready,
    input logic [READ_ID_W-1:0] i_m_rd0_rid,
    input logic [          1:0] i_m_rd0_rresp,

    // Read port 1
    input logic                 i_m_rd1_arvalid,
    input logic                 i_m_rd1_arready,
    input logic [READ_ID_W-1:0] i_m_rd1_arid,
    input logic [   ADDR_W-1:0] i_m_rd1_araddr,
    input logic                 i_m_rd1_rvalid,
    input logic                 i_m_rd1_rready,
    input logic [READ_ID_W-1:0] i_m_rd1_rid,
    input logic [          1:0] i_m_rd1_rresp,

    // Output write master
    input logic                  i_m_out_awvalid,
    input logic                  i_m_out_awready,
    input logic [  OUT_ID_W-1:0] i_m_out_awid,
    input logic [    ADDR_W-1:0] i_m_out_awaddr,
    input logic [           7:0] i_m_out_awlen,
    input logic                  i_m_out_wvalid,
    input logic                  i_m_out_wready,
    input logic [OUT_STRB_W-1:0] i_m_out_wstrb,
    input logic                  i_m_out_bvalid,
    input logic                  i_m_out_bready,
    input logic [  OUT_ID_W-1:0] i_m_out_bid,
    input logic [           1:0] i_m_out_bresp,

    // Output stream
    input logic                  i_m_axis_tvalid,
    input logic                  i_m_axis_tready,
    input logic [OUT_STRB_W-1:0] i_m_axis_tkeep,
    input logic                  i_m_axis_tlast,
    input logic [   TUSER_W-1:0] i_m_axis_tuser,

    input logic [NUM_QUEUES-1:0] i_irq
);

  localparam int AGE_W = 32;
  localparam int RUN_W = 12;
  localparam int PAGE_OFFSET_W = 12;
  localparam int CTRL_BEAT_OFFSET_W = $clog2(CTRL_DATA_W / 8);
  localparam int OUT_BEAT_OFFSET_W = $clog2(OUT_DATA_W / 8);
  localparam int MAX_BURST_BEATS = 16;
  localparam int MAX_PACKET_BEATS = DIM_MAX * FP_W / OUT_DATA_W;
  localparam int PACKET_BEATS_W = $clog2(MAX_PACKET_BEATS) + 2;
  localparam int BUDGET_READS = 220;
  localparam int NEAR_CYCLES = 16;
  localparam int ISSUE_RUN_CYCLES = 16;
  localparam int SHORT_STALL_CYCLES = 64;
  localparam int LONG_STALL_CYCLES = 1000;
  localparam int TXN_GEN_W = CTRL_GEN_W;
  localparam int TXN_SLOT_W = (OUT_TXN_W > CTRL_TXN_W) ? OUT_TXN_W : CTRL_TXN_W;
  localparam int TXN_ID_W = TXN_GEN_W + TXN_SLOT_W;
  localparam int TXN_SLOTS = 2 ** TXN_SLOT_W;
  localparam int TXN_CHANNELS = 3;
  localparam int TXN_CTRL_READ = 0;
  localparam int TXN_CTRL_WRITE = 1;
  localparam int TXN_OUT_WRITE = 2;

  // The three transaction channels share one table layout, as wide as the
  // widest slot number
  if (OUT_GEN_W != TXN_GEN_W) begin : g_id_layout
    $error("output write IDs are not laid out as control IDs");
  end

  function automatic logic [TXN_ID_W-1:0] ctrl_txn_id(input logic [CTRL_ID_W-1:0] id);
    return {id[CTRL_ID_W-1:CTRL_TXN_W], TXN_SLOT_W'(id[CTRL_TXN_W-1:0])};
  endfunction

  function automatic logic [TXN_ID_W-1:0] out_txn_id(input logic [OUT_ID_W-1:0] id);
    return {id[OUT_ID_W-1:OUT_TXN_W], TXN_SLOT_W'(id[OUT_TXN_W-1:0])};
  endfunction

  // Cycle count and reset edges
  logic [AGE_W-1:0] cycle_r;
  logic rst_n_r;
  logic tracking_r;
  logic reset_start;
  logic reset_end;

  always_ff @(posedge i_clk) begin
    rst_n_r <= i_rst_n;
    if (!i_rst_n) begin
      cycle_r <= '0;
    end else begin
      cycle_r <= cycle_r + 1'b1;
    end
  end

  // Every table below holds random state until the first reset cycle, so that cycle
  // must not count as a reset in mid-traffic. The bench starts in reset, which makes
  // this the one flop here that relies on an initial value.
  initial tracking_r = 1'b0;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      tracking_r <= 1'b1;
    end
  end

  assign reset_start = !i_rst_n && rst_n_r && tracking_r;
  assign reset_end   = i_rst_n && !rst_n_r && tracking_r;

  // Read port channels
  logic [NUM_READ_PORTS-1:0] rd_ar_valid;
  logic [NUM_READ_PORTS-1:0] rd_ar_ready;
  logic [NUM_READ_PORTS-1:0] rd_ar_fire;
  logic [NUM_READ_PORTS-1:0] rd_ar_new;
  logic [NUM_READ_PORTS-1:0] rd_ar_waiting_r;
  logic [NUM_READ_PORTS-1:0][READ_ID_W-1:0] rd_ar_id;
  logic [NUM_READ_PORTS-1:0][ADDR_W-1:0] rd_ar_addr;
  logic [NUM_READ_PORTS-1:0] rd_r_fire;
  logic [NUM_READ_PORTS-1:0][READ_ID_W-1:0] rd_r_id;
  logic [NUM_READ_PORTS-1:0][1:0] rd_r_resp;

  assign rd_ar_valid = {i_m_rd1_arvalid, i_m_rd0_arvalid};
  assign rd_ar_ready = {i_m_rd1_arready, i_m_rd0_arready};
  assign rd_ar_fire = rd_ar_valid & rd_ar_ready;
  assign rd_ar_new = rd_ar_valid & ~rd_ar_waiting_r;
  assign rd_ar_id = {i_m_rd1_arid, i_m_rd0_arid};
  assign rd_ar_addr = {i_m_rd1_araddr, i_m_rd0_araddr};
  assign rd_r_fire = {i_m_rd1_rvalid && i_m_rd1_rready, i_m_rd0_rvalid && i_m_rd0_rready};
  assign rd_r_id = {i_m_rd1_rid, i_m_rd0_rid};
  assign rd_r_resp = {i_m_rd1_rresp, i_m_rd0_rresp};

  // Reads in flight per port and MSHR index. An ID is {generation, MSHR index}. The
  // generation last presented on an index names its live read, so a response of any
  // other generation is late. A read that the engine retired and has not presented
  // again still looks outstanding here, and its late response looks normal.
  logic [NUM_READ_PORTS-1:0][NUM_MSHRS-1:0] rd_busy_r;
  logic [READ_GEN_W-1:0] rd_gen_r[NUM_READ_PORTS][NUM_MSHRS];
  logic [AGE_W-1:0] rd_stamp_r[NUM_READ_PORTS][NUM_MSHRS];
  logic [READ_GEN_W-1:0] rd_latest_gen_r[NUM_MSHRS];
  logic [NUM_MSHRS-1:0] rd_presented_r;
  logic [NUM_MSHRS-1:0] rd_late_seen_r;

  logic [NUM_READ_PORTS-1:0][MSHR_W-1:0] rd_ar_index;
  logic [NUM_READ_PORTS-1:0][READ_GEN_W-1:0] rd_ar_gen;
  logic [NUM_READ_PORTS-1:0][MSHR_W-1:0] rd_r_index;
  logic [NUM_READ_PORTS-1:0][READ_GEN_W-1:0] rd_r_gen;

  for (genvar port = 0; port < NUM_READ_PORTS; port++) begin : g_read_fields
    assign rd_ar_index[port] = rd_ar_id[port][MSHR_W-1:0];
    assign rd_ar_gen[port] = rd_ar_id[port][READ_ID_W-1:MSHR_W];
    assign rd_r_index[port] = rd_r_id[port][MSHR_W-1:0];
    assign rd_r_gen[port] = rd_r_id[port][READ_ID_W-1:MSHR_W];
  end

  // Response classes
  logic [NUM_READ_PORTS-1:0] rd_r_owned;
  logic [NUM_READ_PORTS-1:0] rd_r_normal;
  logic [NUM_READ_PORTS-1:0] rd_r_late;
  logic [NUM_READ_PORTS-1:0] rd_r_reissued;
  logic [NUM_READ_PORTS-1:0] rd_r_reused;
  logic [NUM_READ_PORTS-1:0] rd_r_error;
  logic [NUM_READ_PORTS-1:0] rd_r_decerr;
  logic [NUM_READ_PORTS-1:0][AGE_W-1:0] rd_r_stamp;
  logic [NUM_READ_PORTS-1:0] rd_ar_gen_advanced;

  always_comb begin
    for (int port = 0; port < NUM_READ_PORTS; port++) begin
      rd_r_owned[port] = rd_busy_r[port][rd_r_index[port]] && rd_gen_r[port][rd_r_index[port]] == rd_r_gen[port];
      rd_r_normal[port] = rd_r_fire[port] && rd_r_owned[port] && rd_latest_gen_r[rd_r_index[port]] == rd_r_gen[port];
      rd_r_late[port] = rd_r_fire[port] && !rd_r_normal[port];
      rd_r_reused[port] = rd_r_normal[port] && rd_late_seen_r[rd_r_index[port]];
      rd_r_error[port] = rd_r_fire[port] && rd_r_resp[port] == AXI_RESP_SLVERR;
      rd_r_decerr[port] = rd_r_fire[port] && rd_r_resp[port] == AXI_RESP_DECERR;
      rd_r_stamp[port] = rd_stamp_r[port][rd_r_index[port]];
      rd_ar_gen_advanced[port] = rd_ar_new[port] && rd_presented_r[rd_ar_index[port]]
          && rd_latest_gen_r[rd_ar_index[port]] != rd_ar_gen[port];

      rd_r_reissued[port] = 1'b0;
      for (int other = 0; other < NUM_READ_PORTS; other++) begin
        if (rd_busy_r[other][rd_r_index[port]] && rd_gen_r[other][rd_r_index[port]] != rd_r_gen[port]) begin
          rd_r_reissued[port] = rd_r_late[port];
        end
      end
    end
  end

  // Reads outstanding and the oldest of each port
  logic [NUM_READ_PORTS-1:0][MSHR_W:0] rd_outstanding;
  logic [NUM_READ_PORTS-1:0][AGE_W-1:0] rd_oldest;
  logic [MSHR_W+1:0] rd_outstanding_total;

  always_comb begin
    for (int port = 0; port < NUM_READ_PORTS; port++) begin
      rd_outstanding[port] = '0;
      rd_oldest[port] = '1;
      for (int index = 0; index < NUM_MSHRS; index++) begin
        if (rd_busy_r[port][index]) begin
          rd_outstanding[port] = rd_outstanding[port] + 1'b1;
          if (rd_stamp_r[port][index] < rd_oldest[port]) begin
            rd_oldest[port] = rd_stamp_r[port][index];
          end
        end
      end
    end
    rd_outstanding_total = rd_outstanding[0] + rd_outstanding[1];
  end

  // Responses clear before addresses set, so an index accepted again in the cycle
  // that its old response is taken stays outstanding
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_busy_r <= '0;
      rd_presented_r <= '0;
      rd_late_seen_r <= '0;
      rd_ar_waiting_r <= '0;
    end else begin
      rd_ar_waiting_r <= rd_ar_valid & ~rd_ar_ready;

      for (int port = 0; port < NUM_READ_PORTS; port++) begin
        if (rd_r_fire[port] && rd_r_owned[port]) begin
          rd_busy_r[port][rd_r_index[port]] <= 1'b0;
        end
        if (rd_r_late[port]) begin
          rd_late_seen_r[rd_r_index[port]] <= 1'b1;
        end
        if (rd_r_reused[port]) begin
          rd_late_seen_r[rd_r_index[port]] <= 1'b0;
        end
      end

      for (int port = 0; port < NUM_READ_PORTS; port++) begin
        if (rd_ar_new[port]) begin
          rd_latest_gen_r[rd_ar_index[port]] <= rd_ar_gen[port];
          rd_presented_r[rd_ar_index[port]]  <= 1'b1;
        end
        if (rd_ar_fire[port]) begin
          rd_busy_r[port][rd_ar_index[port]]  <= 1'b1;
          rd_gen_r[port][rd_ar_index[port]]   <= rd_ar_gen[port];
          rd_stamp_r[port][rd_ar_index[port]] <= cycle_r;
        end
      end
    end
  end

  // Issue runs, a blocked port and sectors on both sides of a page boundary
  logic [RUN_W-1:0] rd_issue_run_r;
  logic [RUN_W-1:0] rd0_ar_blocked_r;
  logic [SECTOR_ADDR_W-1:0] rd_page_end_sector_r;
  logic [AGE_W-1:0] rd_page_end_stamp_r;
  logic rd_page_end_seen_r;
  logic [NUM_READ_PORTS-1:0][SECTOR_ADDR_W-1:0] rd_ar_sector;
  logic [NUM_READ_PORTS-1:0] rd_ar_page_end;
  logic rd_across_page;

  for (genvar port = 0; port < NUM_READ_PORTS; port++) begin : g_read_sectors
    assign rd_ar_sector[port]   = rd_ar_addr[port][ADDR_W-1:SECTOR_OFFSET_W];
    assign rd_ar_page_end[port] = &rd_ar_addr[port][PAGE_OFFSET_W-1:SECTOR_OFFSET_W];
  end

  always_comb begin
    rd_across_page = 1'b0;
    for (int port = 0; port < NUM_READ_PORTS; port++) begin
      if (rd_ar_fire[port] && rd_page_end_seen_r && rd_ar_sector[port] == rd_page_end_sector_r + 1'b1
          && cycle_r - rd_page_end_stamp_r <= NEAR_CYCLES) begin
        rd_across_page = 1'b1;
      end
    end
    if (&rd_ar_fire && rd_ar_page_end[0] && rd_ar_sector[1] == rd_ar_sector[0] + 1'b1) begin
      rd_across_page = 1'b1;
    end
    if (&rd_ar_fire && rd_ar_page_end[1] && rd_ar_sector[0] == rd_ar_sector[1] + 1'b1) begin
      rd_across_page = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_issue_run_r <= '0;
      rd0_ar_blocked_r <= '0;
      rd_page_end_seen_r <= 1'b0;
    end else begin
      if (!(&rd_ar_fire)) begin
        rd_issue_run_r <= '0;
      end else if (rd_issue_run_r < RUN_W'(ISSUE_RUN_CYCLES)) begin
        rd_issue_run_r <= rd_issue_run_r + 1'b1;
      end

      if (!(i_m_rd0_arvalid && !i_m_rd0_arready)) begin
        rd0_ar_blocked_r <= '0;
      end else if (rd0_ar_blocked_r < RUN_W'(LONG_STALL_CYCLES)) begin
        rd0_ar_blocked_r <= rd0_ar_blocked_r + 1'b1;
      end

      for (int port = 0; port < NUM_READ_PORTS; port++) begin
        if (rd_ar_fire[port] && rd_ar_page_end[port]) begin
          rd_page_end_seen_r   <= 1'b1;
          rd_page_end_sector_r <= rd_ar_sector[port];
          rd_page_end_stamp_r  <= cycle_r;
        end
      end
    end
  end

  // Control reads, completion writes and output writes. An ID is {generation, slot}
  // and is late by the same rule as on the read ports.
  logic [TXN_CHANNELS-1:0] txn_issue_valid;
  logic [TXN_CHANNELS-1:0] txn_issue_ready;
  logic [TXN_CHANNELS-1:0] txn_issue_fire;
  logic [TXN_CHANNELS-1:0] txn_issue_new;
  logic [TXN_CHANNELS-1:0] txn_waiting_r;
  logic [TXN_CHANNELS-1:0][TXN_ID_W-1:0] txn_issue_id;
  logic [TXN_CHANNELS-1:0] txn_done_fire;
  logic [TXN_CHANNELS-1:0] txn_done_last;
  logic [TXN_CHANNELS-1:0][TXN_ID_W-1:0] txn_done_id;
  logic [TXN_CHANNELS-1:0][1:0] txn_done_resp;

  assign txn_issue_valid = {i_m_out_awvalid, i_m_ctrl_awvalid, i_m_ctrl_arvalid};
  assign txn_issue_ready = {i_m_out_awready, i_m_ctrl_awready, i_m_ctrl_arready};
  assign txn_issue_fire = txn_issue_valid & txn_issue_ready;
  assign txn_issue_new = txn_issue_valid & ~txn_waiting_r;
  assign txn_issue_id = {out_txn_id(i_m_out_awid), ctrl_txn_id(i_m_ctrl_awid), ctrl_txn_id(i_m_ctrl_arid)};
  assign txn_done_fire = {
    i_m_out_bvalid && i_m_out_bready, i_m_ctrl_bvalid && i_m_ctrl_bready, i_m_ctrl_rvalid && i_m_ctrl_rready
  };
  assign txn_done_last = {1'b1, 1'b1, i_m_ctrl_rlast};
  assign txn_done_id = {out_txn_id(i_m_out_bid), ctrl_txn_id(i_m_ctrl_bid), ctrl_txn_id(i_m_ctrl_rid)};
  assign txn_done_resp = {i_m_out_bresp, i_m_ctrl_bresp, i_m_ctrl_rresp};

  logic [TXN_CHANNELS-1:0][TXN_SLOTS-1:0] txn_busy_r;
  logic [TXN_GEN_W-1:0] txn_gen_r[TXN_CHANNELS][TXN_SLOTS];
  logic [TXN_GEN_W-1:0] txn_latest_gen_r[TXN_CHANNELS][TXN_SLOTS];

  logic [TXN_CHANNELS-1:0][TXN_SLOT_W-1:0] txn_issue_slot;
  logic [TXN_CHANNELS-1:0][TXN_GEN_W-1:0] txn_issue_gen;
  logic [TXN_CHANNELS-1:0][TXN_SLOT_W-1:0] txn_done_slot;
  logic [TXN_CHANNELS-1:0][TXN_GEN_W-1:0] txn_done_gen;
  logic [TXN_CHANNELS-1:0] txn_done_owned;
  logic [TXN_CHANNELS-1:0] txn_done_late;
  logic [TXN_CHANNELS-1:0] txn_done_error;
  logic [TXN_CHANNELS-1:0] txn_done_decerr;
  logic [TXN_CHANNELS-1:0][TXN_SLOT_W:0] txn_outstanding;

  for (genvar channel = 0; channel < TXN_CHANNELS; channel++) begin : g_txn_fields
    assign txn_issue_slot[channel] = txn_issue_id[channel][TXN_SLOT_W-1:0];
    assign txn_issue_gen[channel]  = txn_issue_id[channel][TXN_ID_W-1:TXN_SLOT_W];
    assign txn_done_slot[channel]  = txn_done_id[channel][TXN_SLOT_W-1:0];
    assign txn_done_gen[channel]   = txn_done_id[channel][TXN_ID_W-1:TXN_SLOT_W];
  end

  always_comb begin
    for (int channel = 0; channel < TXN_CHANNELS; channel++) begin
      txn_done_owned[channel] = txn_busy_r[channel][txn_done_slot[channel]]
          && txn_gen_r[channel][txn_done_slot[channel]] == txn_done_gen[channel];
      txn_done_late[channel] = txn_done_fire[channel] && !(txn_done_owned[channel]
          && txn_latest_gen_r[channel][txn_done_slot[channel]] == txn_done_gen[channel]);
      txn_done_error[channel] = txn_done_fire[channel] && txn_done_resp[channel] == AXI_RESP_SLVERR;
      txn_done_decerr[channel] = txn_done_fire[channel] && txn_done_resp[channel] == AXI_RESP_DECERR;

      txn_outstanding[channel] = '0;
      for (int slot = 0; slot < TXN_SLOTS; slot++) begin
        txn_outstanding[channel] = txn_outstanding[channel] + (TXN_SLOT_W + 1)'(txn_busy_r[channel][slot]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      txn_busy_r <= '0;
      txn_waiting_r <= '0;
    end else begin
      txn_waiting_r <= txn_issue_valid & ~txn_issue_ready;

      for (int channel = 0; channel < TXN_CHANNELS; channel++) begin
        if (txn_done_fire[channel] && txn_done_last[channel] && txn_done_owned[channel]) begin
          txn_busy_r[channel][txn_done_slot[channel]] <= 1'b0;
        end
      end

      for (int channel = 0; channel < TXN_CHANNELS; channel++) begin
        if (txn_issue_new[channel]) begin
          txn_latest_gen_r[channel][txn_issue_slot[channel]] <= txn_issue_gen[channel];
        end
        if (txn_issue_fire[channel]) begin
          txn_busy_r[channel][txn_issue_slot[channel]] <= 1'b1;
          txn_gen_r[channel][txn_issue_slot[channel]]  <= txn_issue_gen[channel];
        end
      end
    end
  end

  // Burst shapes
  logic ctrl_ar_fire;
  logic [ADDR_W-1:0] ctrl_ar_end;
  logic out_aw_fire;
  logic [ADDR_W-1:0] out_aw_end;
  logic [ADDR_W-1:0] out_aw_end_r;
  logic out_aw_seen_r;
  logic out_w_fire;
  logic [RUN_W-1:0] out_w_stall_r;

  assign ctrl_ar_fire = i_m_ctrl_arvalid && i_m_ctrl_arready;
  assign ctrl_ar_end = i_m_ctrl_araddr + ((ADDR_W'(i_m_ctrl_arlen) + 1'b1) << CTRL_BEAT_OFFSET_W);
  assign out_aw_fire = i_m_out_awvalid && i_m_out_awready;
  assign out_aw_end = {i_m_out_awaddr[ADDR_W-1:OUT_BEAT_OFFSET_W], OUT_BEAT_OFFSET_W'(0)}
      + ((ADDR_W'(i_m_out_awlen) + 1'b1) << OUT_BEAT_OFFSET_W);
  assign out_w_fire = i_m_out_wvalid && i_m_out_wready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_aw_seen_r <= 1'b0;
      out_w_stall_r <= '0;
    end else begin
      if (out_aw_fire) begin
        out_aw_seen_r <= 1'b1;
        out_aw_end_r  <= out_aw_end;
      end

      if (!(i_m_out_wvalid && !i_m_out_wready)) begin
        out_w_stall_r <= '0;
      end else if (out_w_stall_r < RUN_W'(LONG_STALL_CYCLES)) begin
        out_w_stall_r <= out_w_stall_r + 1'b1;
      end
    end
  end

  // Stream packets
  logic axis_fire;
  logic axis_first;
  logic [QUEUE_W-1:0] axis_queue;
  logic [PACKET_BEATS_W-1:0] axis_beats_r;
  logic axis_ended_r;
  logic axis_waiting_r;
  logic [QUEUE_W-1:0] axis_queue_r;
  logic axis_queue_seen_r;
  logic [RUN_W-1:0] axis_stall_r;

  assign axis_fire  = i_m_axis_tvalid && i_m_axis_tready;
  assign axis_first = axis_fire && axis_beats_r == '0;
  assign axis_queue = i_m_axis_tuser[QUEUE_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      axis_beats_r <= '0;
      axis_ended_r <= 1'b0;
      axis_waiting_r <= 1'b0;
      axis_queue_seen_r <= 1'b0;
      axis_stall_r <= '0;
    end else begin
      axis_ended_r   <= axis_fire && i_m_axis_tlast;
      axis_waiting_r <= i_m_axis_tvalid && !i_m_axis_tready;

      if (axis_fire && i_m_axis_tlast) begin
        axis_beats_r <= '0;
      end else if (axis_fire && !(&axis_beats_r)) begin
        axis_beats_r <= axis_beats_r + 1'b1;
      end

      if (axis_first) begin
        axis_queue_seen_r <= 1'b1;
        axis_queue_r <= axis_queue;
      end

      if (!(i_m_axis_tvalid && !i_m_axis_tready)) begin
        axis_stall_r <= '0;
      end else if (axis_stall_r < RUN_W'(LONG_STALL_CYCLES)) begin
        axis_stall_r <= axis_stall_r + 1'b1;
      end
    end
  end

  // Interrupts
  logic [NUM_QUEUES-1:0] irq_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_r <= '0;
    end else begin
      irq_r <= i_irq;
    end
  end

  // Read ports
  cp_rd_both_ports_busy :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) rd_outstanding[0] != '0 && rd_outstanding[1] != '0);

  cp_rd_both_ports_issue :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) &rd_ar_fire);

  cp_rd_both_ports_issue_16 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) rd_issue_run_r >= RUN_W'(ISSUE_RUN_CYCLES));

  cp_rd_outstanding_220 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) rd_outstanding_total >= (MSHR_W + 2)'(BUDGET_READS));

  cp_rd_outstanding_256 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) rd_outstanding_total >= (MSHR_W + 2)'(NUM_MSHRS));

  cp_rd_two_responses :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) &rd_r_fire);

  cp_rd_reorder_same_port :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      (rd_r_normal[0] && rd_oldest[0] < rd_r_stamp[0]) || (rd_r_normal[1] && rd_oldest[1] < rd_r_stamp[1]));

  cp_rd_reorder_across_ports :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      rd_r_normal[1] && rd_outstanding[0] != '0 && rd_oldest[0] < rd_r_stamp[1]);

  cp_rd_slverr :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |rd_r_error);

  cp_rd_decerr :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |rd_r_decerr);

  cp_rd_age_4096 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      (rd_outstanding[0] != '0 && cycle_r - rd_oldest[0] >= WDOG_DEFAULT)
      || (rd_outstanding[1] != '0 && cycle_r - rd_oldest[1] >= WDOG_DEFAULT));

  cp_rd_generation_advanced :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |rd_ar_gen_advanced);

  cp_rd_late_response :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |rd_r_late);

  cp_rd_late_on_reissued_index :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |rd_r_reissued);

  cp_rd_index_reused_after_late :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |rd_r_reused);

  cp_rd0_ar_blocked_1000 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) rd0_ar_blocked_r >= RUN_W'(LONG_STALL_CYCLES));

  cp_rd_sectors_across_4k :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) rd_across_page);

  // Control master
  cp_ctrl_reads_outstanding_16 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      txn_outstanding[TXN_CTRL_READ] == (TXN_SLOT_W + 1)'(2 ** CTRL_TXN_W));

  cp_ctrl_burst_16 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) ctrl_ar_fire && i_m_ctrl_arlen == 8'(MAX_BURST_BEATS - 1));

  cp_ctrl_burst_to_page_end :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      ctrl_ar_fire && ctrl_ar_end[PAGE_OFFSET_W-1:0] == '0
      && ctrl_ar_end[ADDR_W-1:PAGE_OFFSET_W] == i_m_ctrl_araddr[ADDR_W-1:PAGE_OFFSET_W] + 1'b1);

  cp_ctrl_read_slverr :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) txn_done_error[TXN_CTRL_READ]);

  cp_ctrl_read_decerr :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) txn_done_decerr[TXN_CTRL_READ]);

  cp_ctrl_late_read :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) txn_done_late[TXN_CTRL_READ]);

  cp_ctrl_write_error :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      txn_done_error[TXN_CTRL_WRITE] || txn_done_decerr[TXN_CTRL_WRITE]);

  // Output write master
  cp_out_burst_at_page_end :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      out_aw_fire && &i_m_out_awaddr[PAGE_OFFSET_W-1:OUT_BEAT_OFFSET_W]);

  cp_out_burst_across_page :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      out_aw_fire && out_aw_seen_r && out_aw_end_r[PAGE_OFFSET_W-1:0] == '0 && i_m_out_awaddr == out_aw_end_r);

  cp_out_burst_16 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) out_aw_fire && i_m_out_awlen == 8'(MAX_BURST_BEATS - 1));

  cp_out_partial_strobe :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) out_w_fire && i_m_out_wstrb != '0 && !(&i_m_out_wstrb));

  cp_out_write_slverr :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) txn_done_error[TXN_OUT_WRITE]);

  cp_out_write_decerr :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) txn_done_decerr[TXN_OUT_WRITE]);

  cp_out_late_write_response :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) txn_done_late[TXN_OUT_WRITE]);

  cp_out_w_stall_64 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) out_w_stall_r >= RUN_W'(SHORT_STALL_CYCLES));

  // Output stream
  cp_axis_stall_64 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) axis_stall_r >= RUN_W'(SHORT_STALL_CYCLES));

  cp_axis_stall_1000 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) axis_stall_r >= RUN_W'(LONG_STALL_CYCLES));

  cp_axis_back_to_back :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) axis_first && axis_ended_r);

  cp_axis_poisoned :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) axis_fire && i_m_axis_tlast && i_m_axis_tuser[TUSER_W-1]);

  cp_axis_partial_last_beat :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) axis_fire && i_m_axis_tlast && !(&i_m_axis_tkeep));

  cp_axis_32_beats :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      axis_fire && i_m_axis_tlast && axis_beats_r == PACKET_BEATS_W'(MAX_PACKET_BEATS - 1));

  cp_axis_queue_switch :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      axis_first && axis_queue_seen_r && axis_queue != axis_queue_r);

  // Register slave and interrupts
  cp_axil_read_slverr :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_s_axil_rvalid && i_s_axil_rready && i_s_axil_rresp == AXI_RESP_SLVERR);

  cp_axil_write_slverr :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_s_axil_bvalid && i_s_axil_bready && i_s_axil_bresp == AXI_RESP_SLVERR);

  cp_axil_read_and_write :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_s_axil_arvalid && i_s_axil_arready && i_s_axil_awvalid && i_s_axil_awready);

  cp_irq_all_queues :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) &i_irq);

  cp_irq_cleared :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |(irq_r & ~i_irq));

  // Reset, sampled on the state the ports showed before it
  cp_reset_reads_outstanding :
  cover property (@(posedge i_clk) reset_start && rd_outstanding_total != '0);

  cp_reset_ctrl_outstanding :
  cover property (@(posedge i_clk) reset_start && txn_outstanding[TXN_CTRL_READ] != '0);

  cp_reset_write_outstanding :
  cover property (@(posedge i_clk) reset_start && txn_outstanding[TXN_OUT_WRITE] != '0);

  cp_reset_mid_packet :
  cover property (@(posedge i_clk) reset_start && (axis_beats_r != '0 || axis_waiting_r));

  cp_reset_access_first_cycle :
  cover property (@(posedge i_clk) reset_end && (i_s_axil_arvalid || i_s_axil_awvalid || i_s_axil_wvalid));

endmodule

bind nh_top nh_tb_cover u_tb_cover (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_s_axil_awvalid(i_s_axil_awvalid),
    .i_s_axil_awready(o_s_axil_awready),
    .i_s_axil_wvalid (i_s_axil_wvalid),
    .i_s_axil_bvalid (o_s_axil_bvalid),
    .i_s_axil_bready (i_s_axil_bready),
    .i_s_axil_bresp  (o_s_axil_bresp),
    .i_s_axil_arvalid(i_s_axil_arvalid),
    .i_s_axil_arready(o_s_axil_arready),
    .i_s_axil_rvalid (o_s_axil_rvalid),
    .i_s_axil_rready (i_s_axil_rready),
    .i_s_axil_rresp  (o_s_axil_rresp),
    .i_m_ctrl_awvalid(o_m_ctrl_awvalid),
    .i_m_ctrl_awready(i_m_ctrl_awready),
    .i_m_ctrl_awid   (o_m_ctrl_awid),
    .i_m_ctrl_bvalid (i_m_ctrl_bvalid),
    .i_m_ctrl_bready (o_m_ctrl_bready),
    .i_m_ctrl_bid    (i_m_ctrl_bid),
    .i_m_ctrl_bresp  (i_m_ctrl_bresp),
    .i_m_ctrl_arvalid(o_m_ctrl_arvalid),
    .i_m_ctrl_arready(i_m_ctrl_arready),
    .i_m_ctrl_arid   (o_m_ctrl_arid),
    .i_m_ctrl_araddr (o_m_ctrl_araddr),
    .i_m_ctrl_arlen  (o_m_ctrl_arlen),
    .i_m_ctrl_rvalid (i_m_ctrl_rvalid),
    .i_m_ctrl_rready (o_m_ctrl_rready),
    .i_m_ctrl_rid    (i_m_ctrl_rid),
    .i_m_ctrl_rresp  (i_m_ctrl_rresp),
    .i_m_ctrl_rlast  (i_m_ctrl_rlast),
    .i_m_rd0_arvalid (o_m_rd0_arvalid),
    .i_m_rd0_arready (i_m_rd0_arready),
    .i_m_rd0_arid    (o_m_rd0_arid),
    .i_m_rd0_araddr  (o_m_rd0_araddr),
    .i_m_rd0_rvalid  (i_m_rd0_rvalid),
    .i_m_rd0_rready  (o_m_rd0_rready),
    .i_m_rd0_rid     (i_m_rd0_rid),
    .i_m_rd0_rresp   (i_m_rd0_rresp),
    .i_m_rd1_arvalid (o_m_rd1_arvalid),
    .i_m_rd1_arready (i_m_rd1_arready),
    .i_m_rd1_arid    (o_m_rd1_arid),
    .i_m_rd1_araddr  (o_m_rd1_araddr),
    .i_m_rd1_rvalid  (i_m_rd1_rvalid),
    .i_m_rd1_rready  (o_m_rd1_rready),
    .i_m_rd1_rid     (i_m_rd1_rid),
    .i_m_rd1_rresp   (i_m_rd1_rresp),
    .i_m_out_awvalid (o_m_out_awvalid),
    .i_m_out_awready (i_m_out_awready),
    .i_m_out_awid    (o_m_out_awid),
    .i_m_out_awaddr  (o_m_out_awaddr),
    .i_m_out_awlen   (o_m_out_awlen),
    .i_m_out_wvalid  (o_m_out_wvalid),
    .i_m_out_wready  (i_m_out_wready),
    .i_m_out_wstrb   (o_m_out_wstrb),
    .i_m_out_bvalid  (i_m_out_bvalid),
    .i_m_out_bready  (o_m_out_bready),
    .i_m_out_bid     (i_m_out_bid),
    .i_m_out_bresp   (i_m_out_bresp),
    .i_m_axis_tvalid (o_m_axis_tvalid),
    .i_m_axis_tready (i_m_axis_tready),
    .i_m_axis_tkeep  (o_m_axis_tkeep),
    .i_m_axis_tlast  (o_m_axis_tlast),
    .i_m_axis_tuser  (o_m_axis_tuser),
    .i_irq           (o_irq)
);
