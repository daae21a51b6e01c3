// Update buffer: G and W of an entry at the same address of two SECDED RAMs
module nh_upd_buf
  import nh_pkg::*;
  import nh_secded_pkg::nh_secded_wide_check_w;
#(
    parameter int DEPTH = UPD_BUF_BEATS / 2,
    localparam int WORD_ADDR_W = $clog2(DEPTH),
    localparam int DATA_W = LANES * FP_W,
    localparam int GRANULE_W = 64,
    localparam int SINGLE_COUNT_W = $clog2(DATA_W / GRANULE_W + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // One beat a cycle into either RAM
    input logic                   i_grad_we,
    input logic                   i_row_we,
    input logic [WORD_ADDR_W-1:0] i_waddr,
    input logic [     DATA_W-1:0] i_wdata,

    input  ecc_inject_t i_ecc_inject,
    output logic        o_ecc_inject_done,

    // Both RAMs read at one address, decoded in the next cycle
    input  logic                    i_re,
    input  logic [ WORD_ADDR_W-1:0] i_raddr,
    output logic [      DATA_W-1:0] o_grad,
    output logic [      DATA_W-1:0] o_row,
    output logic                    o_grad_double,
    output logic                    o_row_double,
    output logic [SINGLE_COUNT_W:0] o_single_count
);

  localparam int CODE_W = DATA_W + nh_secded_wide_check_w(DATA_W, GRANULE_W);

  logic [CODE_W-1:0] write_code;
  logic [CODE_W-1:0] inject_flip;
  logic [CODE_W-1:0] grad_code;
  logic [CODE_W-1:0] row_code;

  nh_secded_enc_wide #(
      .DATA_W   (DATA_W),
      .GRANULE_W(GRANULE_W)
  ) u_enc (
      .i_data(i_wdata),
      .o_code(write_code)
  );

  nh_ecc_inject #(
      .WIDTH(CODE_W)
  ) u_inject (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_arm   (i_ecc_inject.arm[RAM_UPD]),
      .i_double(i_ecc_inject.double),
      .i_bit   (i_ecc_inject.bit_pos),
      .i_we    (i_grad_we || i_row_we),
      .o_flip  (inject_flip),
      .o_done  (o_ecc_inject_done)
  );

  nh_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(CODE_W)
  ) u_grad_ram (
      .i_clk  (i_clk),
      .i_re   (i_re),
      .i_raddr(i_raddr),
      .o_rdata(grad_code),
      .i_we   (i_grad_we),
      .i_waddr(i_waddr),
      .i_wdata(write_code ^ inject_flip)
  );

  nh_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(CODE_W)
  ) u_row_ram (
      .i_clk  (i_clk),
      .i_re   (i_re),
      .i_raddr(i_raddr),
      .o_rdata(row_code),
      .i_we   (i_row_we),
      .i_waddr(i_waddr),
      .i_wdata(write_code ^ inject_flip)
  );

  logic                      grad_single;
  logic                      row_single;
  logic [SINGLE_COUNT_W-1:0] grad_single_count;
  logic [SINGLE_COUNT_W-1:0] row_single_count;
  logic                      unused_single;

  nh_secded_dec_wide #(
      .DATA_W   (DATA_W),
      .GRANULE_W(GRANULE_W)
  ) u_grad_dec (
      .i_code        (grad_code),
      .o_data        (o_grad),
      .o_single      (grad_single),
      .o_double      (o_grad_double),
      .o_single_count(grad_single_count)
  );

  nh_secded_dec_wide #(
      .DATA_W   (DATA_W),
      .GRANULE_W(GRANULE_W)
  ) u_row_dec (
      .i_code        (row_code),
      .o_data        (o_row),
      .o_single      (row_single),
      .o_double      (o_row_double),
      .o_single_count(row_single_count)
  );

  assign o_single_count = (SINGLE_COUNT_W + 1)'(grad_single_count) +
      (SINGLE_COUNT_W + 1)'(row_single_count);
  assign unused_single = grad_single ^ row_single;

`ifndef SYNTHESIS
  // One input beat a cycle, so never both RAMs at once
  a_one_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_grad_we && i_row_we));
`endif

endmodule
