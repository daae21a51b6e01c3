// Testbench wrapper: nh_top with the i_/o_ prefixes taken off, so that the AXI models bind by bus prefix
module nh_tb_top
  import nh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Register slave
    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic [            2:0] s_axil_awprot,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    input  logic [AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [            3:0] s_axil_wstrb,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    output logic [            1:0] s_axil_bresp,
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic [            2:0] s_axil_arprot,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,
    output logic [AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [            1:0] s_axil_rresp,

    // Control master
    output logic                   m_ctrl_awvalid,
    input  logic                   m_ctrl_awready,
    output logic [  CTRL_ID_W-1:0] m_ctrl_awid,
    output logic [     ADDR_W-1:0] m_ctrl_awaddr,
    output logic [            7:0] m_ctrl_awlen,
    output logic [            2:0] m_ctrl_awsize,
    output logic [            1:0] m_ctrl_awburst,
    output logic [            3:0] m_ctrl_awcache,
    output logic [            2:0] m_ctrl_awprot,
    output logic                   m_ctrl_wvalid,
    input  logic                   m_ctrl_wready,
    output logic [CTRL_DATA_W-1:0] m_ctrl_wdata,
    output logic [CTRL_STRB_W-1:0] m_ctrl_wstrb,
    output logic                   m_ctrl_wlast,
    input  logic                   m_ctrl_bvalid,
    output logic                   m_ctrl_bready,
    input  logic [  CTRL_ID_W-1:0] m_ctrl_bid,
    input  logic [            1:0] m_ctrl_bresp,
    output logic                   m_ctrl_arvalid,
    input  logic                   m_ctrl_arready,
    output logic [  CTRL_ID_W-1:0] m_ctrl_arid,
    output logic [     ADDR_W-1:0] m_ctrl_araddr,
    output logic [            7:0] m_ctrl_arlen,
    output logic [            2:0] m_ctrl_arsize,
    output logic [            1:0] m_ctrl_arburst,
    output logic [            3:0] m_ctrl_arcache,
    output logic [            2:0] m_ctrl_arprot,
    input  logic                   m_ctrl_rvalid,
    output logic                   m_ctrl_rready,
    input  logic [  CTRL_ID_W-1:0] m_ctrl_rid,
    input  logic [CTRL_DATA_W-1:0] m_ctrl_rdata,
    input  logic [            1:0] m_ctrl_rresp,
    input  logic                   m_ctrl_rlast,

    // Row memory model: settings and answers from the test, one set per read port
    input  logic [                                  16:0] rd0_ready_chance,
    input  logic [                                  16:0] rd0_valid_chance,
    input  logic                                          rd0_block,
    input  logic [                                  31:0] rd0_block_at,
    input  logic                                          rd0_hold,
    input  logic [                                  63:0] rd0_hold_from,
    input  logic [                                  31:0] rd0_hold_cycles,
    input  logic                                          rd0_in_order,
    output logic [              32+READ_ID_W+ADDR_W-1:0] rd0_accept,
    input  logic [READ_DATA_W+64+READ_ID_W+2+1+32-1:0] rd0_answer,
    input  logic [      READ_DATA_W+2+READ_ID_W+32-1:0] rd0_stray,
    output logic [                                  31:0] rd0_outstanding,
    output logic [                    32+READ_ID_W-1:0] rd0_taken,
    output logic [                    32+READ_ID_W-1:0] rd0_offered,
    input  logic [                                  16:0] rd1_ready_chance,
    input  logic [                                  16:0] rd1_valid_chance,
    input  logic                                          rd1_block,
    input  logic [                                  31:0] rd1_block_at,
    input  logic                                          rd1_hold,
    input  logic [                                  63:0] rd1_hold_from,
    input  logic [                                  31:0] rd1_hold_cycles,
    input  logic                                          rd1_in_order,
    output logic [              32+READ_ID_W+ADDR_W-1:0] rd1_accept,
    input  logic [READ_DATA_W+64+READ_ID_W+2+1+32-1:0] rd1_answer,
    input  logic [      READ_DATA_W+2+READ_ID_W+32-1:0] rd1_stray,
    output logic [                                  31:0] rd1_outstanding,
    output logic [                    32+READ_ID_W-1:0] rd1_taken,
    output logic [                    32+READ_ID_W-1:0] rd1_offered,

    // Output write master
    output logic                  m_out_awvalid,
    input  logic                  m_out_awready,
    output logic [  OUT_ID_W-1:0] m_out_awid,
    output logic [    ADDR_W-1:0] m_out_awaddr,
    output logic [           7:0] m_out_awlen,
    output logic [           2:0] m_out_awsize,
    output logic [           1:0] m_out_awburst,
    output logic [           3:0] m_out_awcache,
    output logic [           2:0] m_out_awprot,
    output logic                  m_out_wvalid,
    input  logic                  m_out_wready,
    output logic [OUT_DATA_W-1:0] m_out_wdata,
    output logic [OUT_STRB_W-1:0] m_out_wstrb,
    output logic                  m_out_wlast,
    input  logic                  m_out_bvalid,
    output logic                  m_out_bready,
    input  logic [  OUT_ID_W-1:0] m_out_bid,
    input  logic [           1:0] m_out_bresp,

    // Output stream
    output logic                  m_axis_tvalid,
    input  logic                  m_axis_tready,
    output logic [OUT_DATA_W-1:0] m_axis_tdata,
    output logic [OUT_STRB_W-1:0] m_axis_tkeep,
    output logic                  m_axis_tlast,
    output logic [   TUSER_W-1:0] m_axis_tuser,

    output logic [NUM_QUEUES-1:0] irq,

    // Cycles since the test held cycle_start for one edge, and the watchdog
    input  logic        cycle_start,
    output logic [63:0] cycle,
    input  logic [63:0] watchdog_at,
    output logic        watchdog,

    // Control read IDs that the test ends without a response, as {number, id}
    input  logic [32+CTRL_ID_W-1:0] ctrl_ar_release,
    // {count, address} of the last output write response
    output logic [   32+ADDR_W-1:0] out_b_ended,
    // Delta cover points, one cycle each once the bench has checked the job
    input  logic [            15:0] delta_cover,

    // FP8 element classes of the rows pooled by jobs that matched the model,
    // held for one edge by the scoreboard (bit order of FP8_COVER in nhtb/env.py)
    input logic [10:0] fp8_checked,

    // Protocol violations seen by the checks below
    output int protocol_errors
);

  // Read ports, answered by the memory model below
  logic                   m_rd0_arvalid;
  logic                   m_rd0_arready;
  logic [  READ_ID_W-1:0] m_rd0_arid;
  logic [     ADDR_W-1:0] m_rd0_araddr;
  logic [            7:0] m_rd0_arlen;
  logic [            2:0] m_rd0_arsize;
  logic [            1:0] m_rd0_arburst;
  logic [            3:0] m_rd0_arcache;
  logic [            2:0] m_rd0_arprot;
  logic                   m_rd0_rvalid;
  logic                   m_rd0_rready;
  logic [  READ_ID_W-1:0] m_rd0_rid;
  logic [READ_DATA_W-1:0] m_rd0_rdata;
  logic [            1:0] m_rd0_rresp;
  logic                   m_rd0_rlast;
  logic                   m_rd1_arvalid;
  logic                   m_rd1_arready;
  logic [  READ_ID_W-1:0] m_rd1_arid;
  logic [     ADDR_W-1:0] m_rd1_araddr;
  logic [            7:0] m_rd1_arlen;
  logic [            2:0] m_rd1_arsize;
  logic [            1:0] m_rd1_arburst;
  logic [            3:0] m_rd1_arcache;
  logic [            2:0] m_rd1_arprot;
  logic                   m_rd1_rvalid;
  logic                   m_rd1_rready;
  logic [  READ_ID_W-1:0] m_rd1_rid;
  logic [READ_DATA_W-1:0] m_rd1_rdata;
  logic [            1:0] m_rd1_rresp;
  logic                   m_rd1_rlast;

  nh_top u_top (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_s_axil_awvalid(s_axil_awvalid),
      .o_s_axil_awready(s_axil_awready),
      .i_s_axil_awaddr (s_axil_awaddr),
      .i_s_axil_awprot (s_axil_awprot),
      .i_s_axil_wvalid (s_axil_wvalid),
      .o_s_axil_wready (s_axil_wready),
      .i_s_axil_wdata  (s_axil_wdata),
      .i_s_axil_wstrb  (s_axil_wstrb),
      .o_s_axil_bvalid (s_axil_bvalid),
      .i_s_axil_bready (s_axil_bready),
      .o_s_axil_bresp  (s_axil_bresp),
      .i_s_axil_arvalid(s_axil_arvalid),
      .o_s_axil_arready(s_axil_arready),
      .i_s_axil_araddr (s_axil_araddr),
      .i_s_axil_arprot (s_axil_arprot),
      .o_s_axil_rvalid (s_axil_rvalid),
      .i_s_axil_rready (s_axil_rready),
      .o_s_axil_rdata  (s_axil_rdata),
      .o_s_axil_rresp  (s_axil_rresp),

      .o_m_ctrl_awvalid(m_ctrl_awvalid),
      .i_m_ctrl_awready(m_ctrl_awready),
      .o_m_ctrl_awid   (m_ctrl_awid),
      .o_m_ctrl_awaddr (m_ctrl_awaddr),
      .o_m_ctrl_awlen  (m_ctrl_awlen),
      .o_m_ctrl_awsize (m_ctrl_awsize),
      .o_m_ctrl_awburst(m_ctrl_awburst),
      .o_m_ctrl_awcache(m_ctrl_awcache),
      .o_m_ctrl_awprot (m_ctrl_awprot),
      .o_m_ctrl_wvalid (m_ctrl_wvalid),
      .i_m_ctrl_wready (m_ctrl_wready),
      .o_m_ctrl_wdata  (m_ctrl_wdata),
      .o_m_ctrl_wstrb  (m_ctrl_wstrb),
      .o_m_ctrl_wlast  (m_ctrl_wlast),
      .i_m_ctrl_bvalid (m_ctrl_bvalid),
      .o_m_ctrl_bready (m_ctrl_bready),
      .i_m_ctrl_bid    (m_ctrl_bid),
      .i_m_ctrl_bresp  (m_ctrl_bresp),
      .o_m_ctrl_arvalid(m_ctrl_arvalid),
      .i_m_ctrl_arready(m_ctrl_arready),
      .o_m_ctrl_arid   (m_ctrl_arid),
      .o_m_ctrl_araddr (m_ctrl_araddr),
      .o_m_ctrl_arlen  (m_ctrl_arlen),
      .o_m_ctrl_arsize (m_ctrl_arsize),
      .o_m_ctrl_arburst(m_ctrl_arburst),
      .o_m_ctrl_arcache(m_ctrl_arcache),
      .o_m_ctrl_arprot (m_ctrl_arprot),
      .i_m_ctrl_rvalid (m_ctrl_rvalid),
      .o_m_ctrl_rready (m_ctrl_rready),
      .i_m_ctrl_rid    (m_ctrl_rid),
      .i_m_ctrl_rdata  (m_ctrl_rdata),
      .i_m_ctrl_rresp  (m_ctrl_rresp),
      .i_m_ctrl_rlast  (m_ctrl_rlast),

      .o_m_rd0_arvalid(m_rd0_arvalid),
      .i_m_rd0_arready(m_rd0_arready),
      .o_m_rd0_arid   (m_rd0_arid),
      .o_m_rd0_araddr (m_rd0_araddr),
      .o_m_rd0_arlen  (m_rd0_arlen),
      .o_m_rd0_arsize (m_rd0_arsize),
      .o_m_rd0_arburst(m_rd0_arburst),
      .o_m_rd0_arcache(m_rd0_arcache),
      .o_m_rd0_arprot (m_rd0_arprot),
      .i_m_rd0_rvalid (m_rd0_rvalid),
      .o_m_rd0_rready (m_rd0_rready),
      .i_m_rd0_rid    (m_rd0_rid),
      .i_m_rd0_rdata  (m_rd0_rdata),
      .i_m_rd0_rresp  (m_rd0_rresp),
      .i_m_rd0_rlast  (m_rd0_rlast),

      .o_m_rd1_arvalid(m_rd1_arvalid),
      .i_m_rd1_arready(m_rd1_arready),
      .o_m_rd1_arid   (m_rd1_arid),
      .o_m_rd1_araddr (m_rd1_araddr),
      .o_m_rd1_arlen  (m_rd1_arlen),
      .o_m_rd1_arsize (m_rd1_arsize),
      .o_m_rd1_arburst(m_rd1_arburst),
      .o_m_rd1_arcache(m_rd1_arcache),
      .o_m_rd1_arprot (m_rd1_arprot),
      .i_m_rd1_rvalid (m_rd1_rvalid),
      .o_m_rd1_rready (m_rd1_rready),
      .i_m_rd1_rid    (m_rd1_rid),
      .i_m_rd1_rdata  (m_rd1_rdata),
      .i_m_rd1_rresp  (m_rd1_rresp),
      .i_m_rd1_rlast  (m_rd1_rlast),

      .o_m_out_awvalid(m_out_awvalid),
      .i_m_out_awready(m_out_awready),
      .o_m_out_awid   (m_out_awid),
      .o_m_out_awaddr (m_out_awaddr),
      .o_m_out_awlen  (m_out_awlen),
      .o_m_out_awsize (m_out_awsize),
      .o_m_out_awburst(m_out_awburst),
      .o_m_out_awcache(m_out_awcache),
      .o_m_out_awprot (m_out_awprot),
      .o_m_out_wvalid (m_out_wvalid),
      .i_m_out_wready (m_out_wready),
      .o_m_out_wdata  (m_out_wdata),
      .o_m_out_wstrb  (m_out_wstrb),
      .o_m_out_wlast  (m_out_wlast),
      .i_m_out_bvalid (m_out_bvalid),
      .o_m_out_bready (m_out_bready),
      .i_m_out_bid    (m_out_bid),
      .i_m_out_bresp  (m_out_bresp),

      .o_m_axis_tvalid(m_axis_tvalid),
      .i_m_axis_tready(m_axis_tready),
      .o_m_axis_tdata (m_axis_tdata),
      .o_m_axis_tkeep (m_axis_tkeep),
      .o_m_axis_tlast (m_axis_tlast),
      .o_m_axis_tuser (m_axis_tuser),

      .o_irq(irq)
  );

  // Handshake rules of every channel the engine drives
  localparam int AX_W = ADDR_W + 8 + 3 + 2 + 4 + 3;

  int handshake_errors[12];
  int format_errors;

  nh_tb_handshake_check #(
      .PAYLOAD_W(2),
      .NAME     ("s_axil b")
  ) u_check_axil_b (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_valid  (s_axil_bvalid),
      .i_ready  (s_axil_bready),
      .i_payload(s_axil_bresp),
      .o_errors (handshake_errors[0])
  );

  nh_tb_handshake_check #(
      .PAYLOAD_W(AXIL_DATA_W + 2),
      .NAME     ("s_axil r")
  ) u_check_axil_r (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_valid  (s_axil_rvalid),
      .i_ready  (s_axil_rready),
      .i_payload({s_axil_rdata, s_axil_rresp}),
      .o_errors (handshake_errors[1])
  );

  nh_tb_handshake_check #(
      .PAYLOAD_W(CTRL_ID_W + AX_W),
      .NAME     ("m_ctrl aw")
  ) u_check_ctrl_aw (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_valid(m_ctrl_awvalid),
      .i_ready(m_ctrl_awready),
      .i_payload({
        m_ctrl_awid,
        m_ctrl_awaddr,
        m_ctrl_awlen,
        m_ctrl_awsize,
        m_ctrl_awburst,
        m_ctrl_awcache,
        m_ctrl_awprot
      }),
      .o_errors(handshake_errors[2])
  );

  nh_tb_handshake_check #(
      .PAYLOAD_W(CTRL_DATA_W + CTRL_STRB_W + 1),
      .NAME     ("m_ctrl w")
  ) u_check_ctrl_w (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_valid  (m_ctrl_wvalid),
      .i_ready  (m_ctrl_wready),
      .i_payload({m_ctrl_wdata, m_ctrl_wstrb, m_ctrl_wlast}),
      .o_errors (handshake_errors[3])
  );

  nh_tb_handshake_check #(
      .PAYLOAD_W(CTRL_ID_W + AX_W),
      .NAME     ("m_ctrl ar")
  ) u_check_ctrl_ar (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_valid(m_ctrl_arvalid),
      .i_ready(m_ctrl_arready),
      .i_payload({
        m_ctrl_arid,
        m_ctrl_araddr,
        m_ctrl_arlen,
        m_ctrl_arsize,
        m_ctrl_arburst,
        m_ctrl_arcache,
        m_ctrl_arprot
      }),
      .o_errors(handshake_errors[4])
  );

  nh_tb_handshake_check #(
      .PAYLOAD_W(READ_ID_W + AX_W),
      .NAME     ("m_rd0 ar")
  ) u_check_rd0_ar (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_valid(m_rd0_arvalid),
      .i_ready(m_rd0_arready),
      .i_payload({
        m_rd0_arid,
        m_rd0_araddr,
        m_rd0_arlen,
        m_rd0_arsize,
        m_rd0_arburst,
        m_rd0_arcache,
        m_rd0_arprot
      }),
      .o_errors(handshake_errors[5])
  );

  nh_tb_handshake_check #(
      .PAYLOAD_W(READ_ID_W + AX_W),
      .NAME     ("m_rd1 ar")
  ) u_check_rd1_ar (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_valid(m_rd1_arvalid),
      .i_ready(m_rd1_arready),
      .i_payload({
        m_rd1_arid,
        m_rd1_araddr,
        m_rd1_arlen,
        m_rd1_arsize,
        m_rd1_arburst,
        m_rd1_arcache,
        m_rd1_arprot
      }),
      .o_errors(handshake_errors[6])
  );

  nh_tb_handshake_check #(
      .PAYLOAD_W(OUT_ID_W + AX_W),
      .NAME     ("m_out aw")
  ) u_check_out_aw (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_valid(m_out_awvalid),
      .i_ready(m_out_awready),
      .i_payload({
        m_out_awid,
        m_out_awaddr,
        m_out_awlen,
        m_out_awsize,
        m_out_awburst,
        m_out_awcache,
        m_out_awprot
      }),
      .o_errors(handshake_errors[7])
  );

  nh_tb_handshake_check #(
      .PAYLOAD_W(OUT_DATA_W + OUT_STRB_W + 1),
      .NAME     ("m_out w")
  ) u_check_out_w (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_valid  (m_out_wvalid),
      .i_ready  (m_out_wready),
      .i_payload({m_out_wdata, m_out_wstrb, m_out_wlast}),
      .o_errors (handshake_errors[8])
  );

  nh_tb_handshake_check #(
      .PAYLOAD_W(OUT_DATA_W + OUT_STRB_W + 1 + TUSER_W),
      .NAME     ("m_axis")
  ) u_check_axis (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_valid  (m_axis_tvalid),
      .i_ready  (m_axis_tready),
      .i_payload({m_axis_tdata, m_axis_tkeep, m_axis_tlast, m_axis_tuser}),
      .o_errors (handshake_errors[9])
  );

  assign handshake_errors[10] = 0;
  assign handshake_errors[11] = 0;

  // Transfer formats of each master
  logic [12:0] ctrl_ar_end;
  logic [12:0] out_aw_end;
  logic [17:0] outputs_up;

  assign ctrl_ar_end = {1'b0, m_ctrl_araddr[11:0]} + 13'((m_ctrl_arlen + 1) * 32);
  assign out_aw_end = {1'b0, m_out_awaddr[11:6], 6'b0} + 13'((m_out_awlen + 1) * 64);
  assign outputs_up = {
    s_axil_awready,
    s_axil_wready,
    s_axil_arready,
    s_axil_bvalid,
    s_axil_rvalid,
    m_ctrl_awvalid,
    m_ctrl_wvalid,
    m_ctrl_arvalid,
    m_ctrl_bready,
    m_ctrl_rready,
    m_rd0_arvalid,
    m_rd0_rready,
    m_rd1_arvalid,
    m_rd1_rready,
    m_out_awvalid,
    m_out_wvalid,
    m_out_bready,
    m_axis_tvalid
  };

  initial format_errors = 0;

  a_reset_idle :
  assert property (@(posedge clk) !rst_n && $past(!rst_n) |-> outputs_up == '0)
  else begin
    format_errors++;
    $display(
        "PROTOCOL reset: ready and valid outputs %b high during reset at %0t (order: axil aw w ar b r, ctrl aw w ar b r, rd0 ar r, rd1 ar r, out aw w b, axis)",
        outputs_up, $time);
  end

  a_ctrl_ar :
  assert property (@(posedge clk) disable iff (!rst_n) m_ctrl_arvalid |->
      m_ctrl_arsize == 3'd5 && m_ctrl_arburst == 2'd1 && m_ctrl_arlen <= 8'd15
      && m_ctrl_araddr[4:0] == '0 && ctrl_ar_end <= 13'h1000 && m_ctrl_arcache == 4'b0011 && m_ctrl_arprot == '0)
  else begin
    format_errors++;
    $display("PROTOCOL m_ctrl ar: bad burst addr %h len %0d size %0d at %0t", m_ctrl_araddr,
             m_ctrl_arlen, m_ctrl_arsize, $time);
  end

  a_ctrl_aw :
  assert property (@(posedge clk) disable iff (!rst_n) m_ctrl_awvalid |->
      m_ctrl_awsize == 3'd5 && m_ctrl_awburst == 2'd1 && m_ctrl_awlen == 8'd0
      && m_ctrl_awaddr[4:0] == '0 && m_ctrl_awcache == 4'b0011 && m_ctrl_awprot == '0)
  else begin
    format_errors++;
    $display("PROTOCOL m_ctrl aw: bad write addr %h len %0d size %0d at %0t", m_ctrl_awaddr,
             m_ctrl_awlen, m_ctrl_awsize, $time);
  end

  a_ctrl_w :
  assert property (@(posedge clk) disable iff (!rst_n) m_ctrl_wvalid |-> m_ctrl_wlast && &m_ctrl_wstrb)
  else begin
    format_errors++;
    $display("PROTOCOL m_ctrl w: record beat without wlast or full wstrb at %0t", $time);
  end

  a_rd0_ar :
  assert property (@(posedge clk) disable iff (!rst_n) m_rd0_arvalid |->
      m_rd0_arlen == '0 && m_rd0_arsize == 3'd6 && m_rd0_arburst == 2'd1 && m_rd0_araddr[5:0] == '0
      && m_rd0_arcache == 4'b0011 && m_rd0_arprot == '0)
  else begin
    format_errors++;
    $display("PROTOCOL m_rd0 ar: not one aligned sector, addr %h at %0t", m_rd0_araddr, $time);
  end

  a_rd1_ar :
  assert property (@(posedge clk) disable iff (!rst_n) m_rd1_arvalid |->
      m_rd1_arlen == '0 && m_rd1_arsize == 3'd6 && m_rd1_arburst == 2'd1 && m_rd1_araddr[5:0] == '0
      && m_rd1_arcache == 4'b0011 && m_rd1_arprot == '0)
  else begin
    format_errors++;
    $display("PROTOCOL m_rd1 ar: not one aligned sector, addr %h at %0t", m_rd1_araddr, $time);
  end

  a_out_aw :
  assert property (@(posedge clk) disable iff (!rst_n) m_out_awvalid |->
      m_out_awsize == 3'd6 && m_out_awburst == 2'd1 && m_out_awlen <= 8'd15 && out_aw_end <= 13'h1000
      && m_out_awcache == 4'b0011 && m_out_awprot == '0)
  else begin
    format_errors++;
    $display("PROTOCOL m_out aw: bad burst addr %h len %0d at %0t", m_out_awaddr, m_out_awlen,
             $time);
  end

  a_axis_keep :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid |->
      m_axis_tkeep[0] && (m_axis_tkeep & (m_axis_tkeep + 1'b1)) == '0 && (m_axis_tlast || &m_axis_tkeep))
  else begin
    format_errors++;
    $display("PROTOCOL m_axis: tkeep %h with tlast %b at %0t", m_axis_tkeep, m_axis_tlast, $time);
  end

  // Cycle count and watchdog
  logic [63:0] edge_cycle;

  assign edge_cycle = cycle + 1'b1;

  always_ff @(posedge clk) begin
    cycle <= cycle_start ? 64'd1 : edge_cycle;
    watchdog <= !cycle_start && edge_cycle > watchdog_at;
  end

  // Row memory model
  int read_port_errors[2];

  nh_tb_read_port #(
      .NAME("m_rd0")
  ) u_read_port0 (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_cycle       (edge_cycle),
      .i_arvalid     (m_rd0_arvalid),
      .o_arready     (m_rd0_arready),
      .i_arid        (m_rd0_arid),
      .i_araddr      (m_rd0_araddr),
      .o_rvalid      (m_rd0_rvalid),
      .i_rready      (m_rd0_rready),
      .o_rid         (m_rd0_rid),
      .o_rdata       (m_rd0_rdata),
      .o_rresp       (m_rd0_rresp),
      .o_rlast       (m_rd0_rlast),
      .i_ready_chance(rd0_ready_chance),
      .i_valid_chance(rd0_valid_chance),
      .i_block       (rd0_block),
      .i_block_at    (rd0_block_at),
      .i_hold        (rd0_hold),
      .i_hold_from   (rd0_hold_from),
      .i_hold_cycles (rd0_hold_cycles),
      .i_in_order    (rd0_in_order),
      .o_accept      (rd0_accept),
      .i_answer      (rd0_answer),
      .i_stray       (rd0_stray),
      .o_outstanding (rd0_outstanding),
      .o_taken       (rd0_taken),
      .o_offered     (rd0_offered),
      .o_errors      (read_port_errors[0])
  );

  nh_tb_read_port #(
      .NAME("m_rd1")
  ) u_read_port1 (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_cycle       (edge_cycle),
      .i_arvalid     (m_rd1_arvalid),
      .o_arready     (m_rd1_arready),
      .i_arid        (m_rd1_arid),
      .i_araddr      (m_rd1_araddr),
      .o_rvalid      (m_rd1_rvalid),
      .i_rready      (m_rd1_rready),
      .o_rid         (m_rd1_rid),
      .o_rdata       (m_rd1_rdata),
      .o_rresp       (m_rd1_rresp),
      .o_rlast       (m_rd1_rlast),
      .i_ready_chance(rd1_ready_chance),
      .i_valid_chance(rd1_valid_chance),
      .i_block       (rd1_block),
      .i_block_at    (rd1_block_at),
      .i_hold        (rd1_hold),
      .i_hold_from   (rd1_hold_from),
      .i_hold_cycles (rd1_hold_cycles),
      .i_in_order    (rd1_in_order),
      .o_accept      (rd1_accept),
      .i_answer      (rd1_answer),
      .i_stray       (rd1_stray),
      .o_outstanding (rd1_outstanding),
      .o_taken       (rd1_taken),
      .o_offered     (rd1_offered),
      .o_errors      (read_port_errors[1])
  );

  // IDs outstanding on the control and output masters
  int id_errors[3];
  logic [32+ADDR_W-1:0] ctrl_ar_ended;
  logic [32+ADDR_W-1:0] ctrl_aw_ended;

  nh_tb_delta_cover u_delta_cover (
      .i_clk   (clk),
      .i_events(delta_cover)
  );

  nh_tb_id_check #(
      .ID_W  (CTRL_ID_W),
      .ADDR_W(ADDR_W),
      .NAME  ("m_ctrl read")
  ) u_ids_ctrl_ar (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_issue        (m_ctrl_arvalid && m_ctrl_arready),
      .i_issue_id     (m_ctrl_arid),
      .i_issue_address(m_ctrl_araddr),
      .i_end          (m_ctrl_rvalid && m_ctrl_rready && m_ctrl_rlast),
      .i_end_id       (m_ctrl_rid),
      .i_release      (ctrl_ar_release),
      .o_ended        (ctrl_ar_ended),
      .o_errors       (id_errors[0])
  );

  nh_tb_id_check #(
      .ID_W  (CTRL_ID_W),
      .ADDR_W(ADDR_W),
      .NAME  ("m_ctrl write")
  ) u_ids_ctrl_aw (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_issue        (m_ctrl_awvalid && m_ctrl_awready),
      .i_issue_id     (m_ctrl_awid),
      .i_issue_address(m_ctrl_awaddr),
      .i_end          (m_ctrl_bvalid && m_ctrl_bready),
      .i_end_id       (m_ctrl_bid),
      .i_release      ('0),
      .o_ended        (ctrl_aw_ended),
      .o_errors       (id_errors[1])
  );

  nh_tb_id_check #(
      .ID_W  (OUT_ID_W),
      .ADDR_W(ADDR_W),
      .NAME  ("m_out write")
  ) u_ids_out_aw (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_issue        (m_out_awvalid && m_out_awready),
      .i_issue_id     (m_out_awid),
      .i_issue_address(m_out_awaddr),
      .i_end          (m_out_bvalid && m_out_bready),
      .i_end_id       (m_out_bid),
      .i_release      ('0),
      .o_ended        (out_b_ended),
      .o_errors       (id_errors[2])
  );

  // Unit boundaries inside nh_top, for the throughput tests. The order of the
  // channels is the order of STALL_CHANNELS in nhtb/perf.py.
  localparam int STALL_CHANNELS = 26;

  logic [STALL_CHANNELS-1:0] stall_valid;
  logic [STALL_CHANNELS-1:0] stall_ready;
  logic [32*STALL_CHANNELS-1:0] stall_transfers;
  logic [32*STALL_CHANNELS-1:0] stall_stalls;
  logic [63:0] lanes_busy;

  // A netlist has no unit instances to probe, so its runs count nothing here
`ifndef NH_TB_NETLIST
  assign stall_valid = {
    u_top.u_csr.i_dispatch_valid,
    u_top.u_csr.o_ctrl_rd_req_valid,
    u_top.u_csr.o_token_valid,
    u_top.u_agen.o_req_valid,
    u_top.u_agen.o_meta_valid,
    u_top.u_cache.o_hit_valid,
    u_top.u_mshr.o_tagop_valid,
    u_top.u_mshr.o_m_rd_arvalid,
    u_top.u_mshr.o_fill_valid,
    u_top.u_mshr.o_fill_wr_valid,
    u_top.u_rob.i_wr_valid,
    u_top.u_deq.i_meta_valid,
    u_top.u_deq.o_beat_valid,
    u_top.u_red.o_final_valid,
    u_top.u_fin.o_out_valid,
    m_out_wvalid,
    m_axis_tvalid
  };
  assign stall_ready = {
    u_top.u_csr.o_dispatch_ready,
    u_top.u_csr.i_ctrl_rd_req_ready,
    u_top.u_csr.i_token_ready,
    u_top.u_agen.i_req_ready,
    u_top.u_agen.i_meta_ready,
    u_top.u_cache.i_hit_ready,
    u_top.u_mshr.i_tagop_ready,
    u_top.u_mshr.i_m_rd_arready,
    u_top.u_mshr.i_fill_ready,
    u_top.u_mshr.i_fill_wr_ready,
    u_top.u_rob.o_wr_ready,
    u_top.u_deq.o_meta_ready,
    u_top.u_deq.i_beat_ready,
    u_top.u_red.i_final_ready,
    u_top.u_fin.i_out_ready,
    m_out_wready,
    m_axis_tready
  };

  nh_tb_stall_count #(
      .CHANNELS(STALL_CHANNELS)
  ) u_stall_count (
      .i_clk      (clk),
      .i_valid    (stall_valid),
      .i_ready    (stall_ready),
      .o_transfers(stall_transfers),
      .o_stalls   (stall_stalls)
  );

  // Lanes carrying data into the reducer
  initial lanes_busy = '0;

  always @(posedge clk) begin
    if (u_top.u_deq.o_beat_valid && u_top.u_deq.i_beat_ready) begin
      lanes_busy <= lanes_busy + 64'($countones(u_top.u_deq.o_beat.lane_valid));
    end
  end
`else
  assign stall_valid = '0;
  assign stall_ready = '0;
  assign stall_transfers = '0;
  assign stall_stalls = '0;
  assign lanes_busy = '0;
`endif

  // Resource probes: every one reads its idle value once the engine has
  // drained, after an abort or a watchdog retirement too
`ifndef NH_TB_NETLIST
  localparam int CTRL_READS_W = $clog2(nh_qmgr_pkg::RD_SLOTS + 1);
  localparam int CTRL_WRITES_W = $clog2(nh_qmgr_pkg::WR_SLOTS + 1);
  localparam int OUT_WRITES_W = OUT_TXN_W + 1;
  localparam int JOB_SLOTS_W = $clog2(NUM_JOB_SLOTS + 1);

  logic [     ROB_SLOT_W:0] probe_rob_free;
  logic [         MSHR_W:0] probe_mshr_busy;
  logic [         MSHR_W:0] probe_read_ids_busy;
  logic [ CTRL_READS_W-1:0] probe_ctrl_reads_busy;
  logic [CTRL_WRITES_W-1:0] probe_ctrl_writes_busy;
  logic [ OUT_WRITES_W-1:0] probe_out_writes_busy;
  logic [  JOB_SLOTS_W-1:0] probe_job_slots_busy;

  // A read ID is outstanding from its AR handshake until its answer is taken
  // or the watchdog retires it
  logic [    NUM_MSHRS-1:0] read_ids_busy;

  assign read_ids_busy = u_top.u_mshr.wait_vec & ~u_top.u_mshr.issue_r & ~u_top.u_mshr.on_ar_r;

  assign probe_rob_free = u_top.u_rob.o_free_count;
  assign probe_mshr_busy = (MSHR_W + 1)'(NUM_MSHRS - $countones(u_top.u_mshr.free_vec));
  assign probe_read_ids_busy = (MSHR_W + 1)'($countones(read_ids_busy));
  assign probe_ctrl_reads_busy = CTRL_READS_W'($countones(u_top.u_qmgr.u_rd.slot_busy));
  assign probe_ctrl_writes_busy = CTRL_WRITES_W'($countones(u_top.u_qmgr.u_cpl.ws_busy));
  assign probe_out_writes_busy = OUT_WRITES_W'($countones(u_top.u_out.u_txn.busy_r));
  assign probe_job_slots_busy = JOB_SLOTS_W'($countones(u_top.u_qmgr.u_slots.busy_r));
`endif

  // FP8 element classes. Only the model knows which elements a job read, so
  // these points count the scoreboard's reports rather than port activity.
  cp_fp8_e4m3_zero :
  cover property (@(posedge clk) disable iff (!rst_n) fp8_checked[0]);

  cp_fp8_e4m3_subnormal :
  cover property (@(posedge clk) disable iff (!rst_n) fp8_checked[1]);

  cp_fp8_e4m3_normal :
  cover property (@(posedge clk) disable iff (!rst_n) fp8_checked[2]);

  cp_fp8_e4m3_largest :
  cover property (@(posedge clk) disable iff (!rst_n) fp8_checked[3]);

  cp_fp8_e4m3_nan :
  cover property (@(posedge clk) disable iff (!rst_n) fp8_checked[4]);

  cp_fp8_e5m2_zero :
  cover property (@(posedge clk) disable iff (!rst_n) fp8_checked[5]);

  cp_fp8_e5m2_subnormal :
  cover property (@(posedge clk) disable iff (!rst_n) fp8_checked[6]);

  cp_fp8_e5m2_normal :
  cover property (@(posedge clk) disable iff (!rst_n) fp8_checked[7]);

  cp_fp8_e5m2_largest :
  cover property (@(posedge clk) disable iff (!rst_n) fp8_checked[8]);

  cp_fp8_e5m2_nan :
  cover property (@(posedge clk) disable iff (!rst_n) fp8_checked[9]);

  cp_fp8_e5m2_infinity :
  cover property (@(posedge clk) disable iff (!rst_n) fp8_checked[10]);

  always_comb begin
    protocol_errors = format_errors + read_port_errors[0] + read_port_errors[1];
    for (int i = 0; i < 12; i++) begin
      protocol_errors += handshake_errors[i];
    end
    for (int i = 0; i < 3; i++) begin
      protocol_errors += id_errors[i];
    end
  end

endmodule
