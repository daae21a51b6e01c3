// One ASAP7 register-file macro (one read and one write port), chosen by MACRO
module nh_ram_macro_1r1w
  import nh_ram_pkg::*;
#(
    parameter macro_e MACRO = FAKEREGFILE_128X64,
    localparam int DEPTH = macro_depth(MACRO),
    localparam int WIDTH = macro_width(MACRO),
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_re,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic [ WIDTH-1:0] o_rdata,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [ WIDTH-1:0] i_wdata
);

  // The wrapper writes whole words, so the bit mask stays all ones
  localparam logic [WIDTH-1:0] WRITE_MASK = '1;

  case (MACRO)
    FAKEREGFILE_128X64: begin : g_128x64
      fakeregfile_128x64 u_macro (
          .rclk     (i_clk),
          .ren_in   (i_re),
          .raddr_in (i_raddr),
          .rdata_out(o_rdata),
          .wclk     (i_clk),
          .wen_in   (i_we),
          .waddr_in (i_waddr),
          .wdata_in (i_wdata),
          .wmask_in (WRITE_MASK)
      );
    end
    FAKEREGFILE_64X64: begin : g_64x64
      fakeregfile_64x64 u_macro (
          .rclk     (i_clk),
          .ren_in   (i_re),
          .raddr_in (i_raddr),
          .rdata_out(o_rdata),
          .wclk     (i_clk),
          .wen_in   (i_we),
          .waddr_in (i_waddr),
          .wdata_in (i_wdata),
          .wmask_in (WRITE_MASK)
      );
    end
    FAKEREGFILE_32X46: begin : g_32x46
      fakeregfile_32x46 u_macro (
          .rclk     (i_clk),
          .ren_in   (i_re),
          .raddr_in (i_raddr),
          .rdata_out(o_rdata),
          .wclk     (i_clk),
          .wen_in   (i_we),
          .waddr_in (i_waddr),
          .wdata_in (i_wdata),
          .wmask_in (WRITE_MASK)
      );
    end
    default:
    begin : g_bad_macro
      $fatal(1, "nh_ram_macro_1r1w: %s is not a register-file macro", MACRO.name());
    end
  endcase

endmodule
