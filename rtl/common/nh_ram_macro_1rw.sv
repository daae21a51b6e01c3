// One single-port ASAP7 macro, chosen by MACRO
module nh_ram_macro_1rw
  import nh_ram_pkg::*;
#(
    parameter macro_e MACRO = FAKERAM7_256X256,
    localparam int DEPTH = macro_depth(MACRO),
    localparam int WIDTH = macro_width(MACRO),
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_ce,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

  case (MACRO)
    FAKERAM7_256X256: begin : g_256x256
      fakeram7_256x256 u_macro (
          .clk    (i_clk),
          .ce_in  (i_ce),
          .we_in  (i_we),
          .addr_in(i_addr),
          .wd_in  (i_wdata),
          .rd_out (o_rdata)
      );
    end
    FAKERAM7_256X32: begin : g_256x32
      fakeram7_256x32 u_macro (
          .clk    (i_clk),
          .ce_in  (i_ce),
          .we_in  (i_we),
          .addr_in(i_addr),
          .wd_in  (i_wdata),
          .rd_out (o_rdata)
      );
    end
    FAKERAM7_256X34: begin : g_256x34
      fakeram7_256x34 u_macro (
          .clk    (i_clk),
          .ce_in  (i_ce),
          .we_in  (i_we),
          .addr_in(i_addr),
          .wd_in  (i_wdata),
          .rd_out (o_rdata)
      );
    end
    FAKERAM7_128X64: begin : g_128x64
      fakeram7_128x64 u_macro (
          .clk    (i_clk),
          .ce_in  (i_ce),
          .we_in  (i_we),
          .addr_in(i_addr),
          .wd_in  (i_wdata),
          .rd_out (o_rdata)
      );
    end
    FAKERAM7_64X256: begin : g_64x256
      fakeram7_64x256 u_macro (
          .clk    (i_clk),
          .ce_in  (i_ce),
          .we_in  (i_we),
          .addr_in(i_addr),
          .wd_in  (i_wdata),
          .rd_out (o_rdata)
      );
    end
    FAKERAM7_64X28: begin : g_64x28
      fakeram7_64x28 u_macro (
          .clk    (i_clk),
          .ce_in  (i_ce),
          .we_in  (i_we),
          .addr_in(i_addr),
          .wd_in  (i_wdata),
          .rd_out (o_rdata)
      );
    end
    FAKERAM7_64X25: begin : g_64x25
      fakeram7_64x25 u_macro (
          .clk    (i_clk),
          .ce_in  (i_ce),
          .we_in  (i_we),
          .addr_in(i_addr),
          .wd_in  (i_wdata),
          .rd_out (o_rdata)
      );
    end
    FAKERAM7_64X21: begin : g_64x21
      fakeram7_64x21 u_macro (
          .clk    (i_clk),
          .ce_in  (i_ce),
          .we_in  (i_we),
          .addr_in(i_addr),
          .wd_in  (i_wdata),
          .rd_out (o_rdata)
      );
    end
    FAKERAM7_2048X39: begin : g_2048x39
      fakeram7_2048x39 u_macro (
          .clk    (i_clk),
          .ce_in  (i_ce),
          .we_in  (i_we),
          .addr_in(i_addr),
          .wd_in  (i_wdata),
          .rd_out (o_rdata)
      );
    end
    default:
    begin : g_bad_macro
      $fatal(1, "nh_ram_macro_1rw: %s is not a single-port macro", MACRO.name());
    end
  endcase

endmodule
