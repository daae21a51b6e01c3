module nh_rob
  import nh_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Allocation, in order
    input  logic [           1:0] i_alloc_count,
    output logic [ROB_SLOT_W-1:0] o_alloc_slot,
    output logic [  ROB_SLOT_W:0] o_free_count,

    // Writes: cache bank 0, cache bank 1, fill port 0, fill port 1
    input  logic       [3:0] i_wr_valid,
    output logic       [3:0] o_wr_ready,
    input  rob_write_t [3:0] i_wr,

    // Slot state
    output logic [ROB_SLOTS-1:0] o_slot_filled,

    // Reads of two consecutive slots, fixed latency
    input  logic                                   i_rd_valid,
    input  logic    [ROB_SLOT_W-1:0]               i_rd_slot,
    output logic                                   o_rd_valid,
    output logic    [           1:0][SECTOR_W-1:0] o_rd_data,
    output rd_err_e [           1:0]               o_rd_err,
    output logic    [           1:0]               o_rd_ecc_double,

    // Release, in order
    input logic [1:0] i_release_count,

    // ECC
    output ecc_count_t  o_ecc_count,
    input  ecc_inject_t i_ecc_inject,
    output logic        o_ecc_inject_done
);

endmodule
