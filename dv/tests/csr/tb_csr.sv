// nh_csr on its own, with the job context and the token, outcome and record
// structs laid out as plain ports for the bench
module tb_csr
  import nh_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Job context, written into one slot
    input logic                     i_ctx_we,
    input logic [   JOB_SLOT_W-1:0] i_ctx_slot,
    input logic                     i_ctx_update,
    input logic                     i_ctx_idx64,
    input logic                     i_ctx_wsum,
    input logic                     i_ctx_delta,
    input logic [              1:0] i_ctx_code_w,
    input logic [        BAG_W-1:0] i_ctx_num_bags,
    input logic [       ADDR_W-1:0] i_ctx_offsets_addr,
    input logic [       ADDR_W-1:0] i_ctx_indices_addr,
    input logic [       ADDR_W-1:0] i_ctx_weights_addr,
    input logic [       ADDR_W-1:0] i_ctx_bases_addr,
    input logic [    ROW_NUM_W-1:0] i_ctx_last_row,

    // Dispatch and abort
    input  logic                  i_dispatch_valid,
    output logic                  o_dispatch_ready,
    input  logic [JOB_SLOT_W-1:0] i_dispatch_slot,
    input  logic                  i_abort_valid,
    input  logic [JOB_SLOT_W-1:0] i_abort_slot,

    // Control reads
    output logic                   o_rd_req_valid,
    input  logic                   i_rd_req_ready,
    output logic [     ADDR_W-1:0] o_rd_req_addr,
    output logic [            7:0] o_rd_req_len,
    output logic [ CTRL_TAG_W-1:0] o_rd_req_tag,
    input  logic                   i_rd_rsp_valid,
    input  logic [CTRL_DATA_W-1:0] i_rd_rsp_data,
    input  logic [ CTRL_TAG_W-1:0] i_rd_rsp_tag,
    input  logic                   i_rd_rsp_last,
    input  logic [            1:0] i_rd_rsp_err,

    // Tokens
    output logic                  o_token_valid,
    input  logic                  i_token_ready,
    output logic [JOB_SLOT_W-1:0] o_token_job,
    output logic [     BAG_W-1:0] o_token_bag,
    output logic [   INDEX_W-1:0] o_token_index,
    output logic [  WEIGHT_W-1:0] o_token_weight,
    output logic                  o_token_first,
    output logic                  o_token_last,
    output logic                  o_token_no_row,
    output logic                  o_token_poison,
    output logic [           4:0] o_token_reason,
    output logic                  o_token_eoj,
    output logic                  o_token_row_bag,

    // Outcome of one slot
    input  logic [JOB_SLOT_W-1:0] i_end_slot,
    output logic [           1:0] o_end_status,
    output logic [           4:0] o_end_reason,
    output logic [   INDEX_W-1:0] o_end_position,
    output logic [       BAG_W:0] o_end_bags,

    // Error records
    output logic               o_err_valid,
    input  logic               i_err_ready,
    output logic [        4:0] o_err_reason,
    output logic [INDEX_W-1:0] o_err_index,

    // Error injection into the read buffer
    input  logic        i_inject_arm,
    input  logic        i_inject_double,
    input  logic [10:0] i_inject_bit,
    output logic        o_inject_done,
    output logic [ 1:0] o_ecc_single,
    output logic [ 1:0] o_ecc_double
);

  job_ctx_t     [NUM_JOB_SLOTS-1:0] ctx_r;
  dispatch_t                        dispatch;
  ctrl_rd_req_t                     rd_req;
  ctrl_rd_rsp_t                     rd_rsp;
  token_t                           token;
  job_end_t     [NUM_JOB_SLOTS-1:0] job_end;
  err_event_t                       err_event;
  ecc_count_t                       ecc_count;
  ecc_inject_t                      ecc_inject;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctx_r <= '0;
    end else if (i_ctx_we) begin
      ctx_r[i_ctx_slot] <= '0;
      ctx_r[i_ctx_slot].update <= i_ctx_update;
      ctx_r[i_ctx_slot].idx64 <= i_ctx_idx64;
      ctx_r[i_ctx_slot].pool <= i_ctx_wsum ? POOL_WSUM : POOL_SUM;
      ctx_r[i_ctx_slot].delta <= i_ctx_delta;
      ctx_r[i_ctx_slot].code_w <= code_w_e'(i_ctx_code_w);
      ctx_r[i_ctx_slot].num_bags <= i_ctx_num_bags;
      ctx_r[i_ctx_slot].offsets_addr <= i_ctx_offsets_addr;
      ctx_r[i_ctx_slot].indices_addr <= i_ctx_indices_addr;
      ctx_r[i_ctx_slot].weights_addr <= i_ctx_weights_addr;
      ctx_r[i_ctx_slot].bases_addr <= i_ctx_bases_addr;
      ctx_r[i_ctx_slot].tdesc.last_row <= i_ctx_last_row;
    end
  end

  always_comb begin
    dispatch = '0;
    dispatch.slot = i_dispatch_slot;
    rd_rsp.data = i_rd_rsp_data;
    rd_rsp.tag = i_rd_rsp_tag;
    rd_rsp.last = i_rd_rsp_last;
    rd_rsp.err = rd_err_e'(i_rd_rsp_err);
    ecc_inject = '0;
    ecc_inject.arm[RAM_CSRBUF] = i_inject_arm;
    ecc_inject.double = i_inject_double;
    ecc_inject.bit_pos = i_inject_bit;
  end

  nh_csr u_dut (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_job_ctx          (ctx_r),
      .i_dispatch_valid   (i_dispatch_valid),
      .o_dispatch_ready   (o_dispatch_ready),
      .i_dispatch         (dispatch),
      .i_abort_valid      (i_abort_valid),
      .i_abort_slot       (i_abort_slot),
      .o_ctrl_rd_req_valid(o_rd_req_valid),
      .i_ctrl_rd_req_ready(i_rd_req_ready),
      .o_ctrl_rd_req      (rd_req),
      .i_ctrl_rd_rsp_valid(i_rd_rsp_valid),
      .i_ctrl_rd_rsp      (rd_rsp),
      .o_token_valid      (o_token_valid),
      .i_token_ready      (i_token_ready),
      .o_token            (token),
      .o_job_end          (job_end),
      .o_err_valid        (o_err_valid),
      .i_err_ready        (i_err_ready),
      .o_err_event        (err_event),
      .o_ecc_count        (ecc_count),
      .i_ecc_inject       (ecc_inject),
      .o_ecc_inject_done  (o_inject_done)
  );

  assign o_rd_req_addr = rd_req.addr;
  assign o_rd_req_len = rd_req.len;
  assign o_rd_req_tag = rd_req.tag;
  assign o_token_job = token.job_slot;
  assign o_token_bag = token.bag;
  assign o_token_index = token.index;
  assign o_token_weight = token.weight;
  assign o_token_first = token.first;
  assign o_token_last = token.last;
  assign o_token_no_row = token.no_row;
  assign o_token_poison = token.poison;
  assign o_token_reason = token.reason;
  assign o_token_eoj = token.eoj;
  assign o_token_row_bag = token.row_bag;
  assign o_end_status = job_end[i_end_slot].status;
  assign o_end_reason = job_end[i_end_slot].reason;
  assign o_end_position = job_end[i_end_slot].position;
  assign o_end_bags = job_end[i_end_slot].bags;
  assign o_err_reason = err_event.reason;
  assign o_err_index = err_event.index;
  assign o_ecc_single = ecc_count.single;
  assign o_ecc_double = ecc_count.double;

endmodule
