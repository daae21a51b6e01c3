module nh_mshr
  import nh_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Read ports (AR, R)
    output logic [NUM_READ_PORTS-1:0]                  o_m_rd_arvalid,
    input  logic [NUM_READ_PORTS-1:0]                  i_m_rd_arready,
    output logic [NUM_READ_PORTS-1:0][  READ_ID_W-1:0] o_m_rd_arid,
    output logic [NUM_READ_PORTS-1:0][     ADDR_W-1:0] o_m_rd_araddr,
    input  logic [NUM_READ_PORTS-1:0]                  i_m_rd_rvalid,
    output logic [NUM_READ_PORTS-1:0]                  o_m_rd_rready,
    input  logic [NUM_READ_PORTS-1:0][  READ_ID_W-1:0] i_m_rd_rid,
    input  logic [NUM_READ_PORTS-1:0][READ_DATA_W-1:0] i_m_rd_rdata,
    input  logic [NUM_READ_PORTS-1:0][            1:0] i_m_rd_rresp,
    input  logic [NUM_READ_PORTS-1:0]                  i_m_rd_rlast,

    input logic [NUM_READ_PORTS-1:0][WDOG_W-1:0] i_wdog_read,

    // Fill data and replays into the ROB
    output logic       [NUM_READ_PORTS-1:0] o_fill_valid,
    input  logic       [NUM_READ_PORTS-1:0] i_fill_ready,
    output rob_write_t [NUM_READ_PORTS-1:0] o_fill,

    // Signals to and from nh_cache are added here by the cache design

    // Errors (late responses, counted)
    output logic       o_err_valid,
    input  logic       i_err_ready,
    output err_event_t o_err_event
);

endmodule
