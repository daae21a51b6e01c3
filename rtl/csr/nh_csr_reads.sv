// Control reads of nh_csr. The readers share one request register by
// round-robin, and each read takes a free tag that remembers where its beats
// go. A returned beat is looked up by tag, encoded with SECDED (and an
// injected error, when one is armed) and handed on a cycle later to land in
// its buffer.
module nh_csr_reads
  import nh_pkg::*;
  import nh_csr_pkg::*;
#(
    parameter int READERS = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // Readers
    input  logic      [READERS-1:0] i_want,
    input  read_req_t [READERS-1:0] i_req,
    output logic      [READERS-1:0] o_grant,
    output logic                    o_commit,
    output read_req_t               o_chosen,

    // Control reads
    output logic         o_ctrl_rd_req_valid,
    input  logic         i_ctrl_rd_req_ready,
    output ctrl_rd_req_t o_ctrl_rd_req,
    input  logic         i_ctrl_rd_rsp_valid,
    input  ctrl_rd_rsp_t i_ctrl_rd_rsp,

    // Error injection into the buffers
    input  ecc_inject_t i_ecc_inject,
    output logic        o_ecc_inject_done,

    // Beats to land, and the job that a failed beat ends
    output logic     o_land_valid,
    output land_t    o_land,
    output end_req_t o_end,

    // Job state, for the checks only
    input logic [NUM_JOB_SLOTS-1:0] i_active,
    input logic                     i_eoj,
    input logic [   JOB_SLOT_W-1:0] i_eoj_job
);


  // Requests and tags
  logic         [        READERS-1:0] reader_grant;
  logic         [$clog2(READERS)-1:0] unused_reader_idx;
  logic                               reader_any;
  read_req_t                          chosen;
  logic         [       NUM_TAGS-1:0] tag_free_r;
  tag_entry_t   [       NUM_TAGS-1:0] tag_r;
  logic                               tag_found;
  logic         [     CTRL_TAG_W-1:0] tag_idx;
  logic         [       NUM_TAGS-1:0] unused_tag_onehot;
  logic                               commit;
  logic                               req_valid_r;
  ctrl_rd_req_t                       req_r;

  // Responses
  logic                               rsp_valid_r;
  ctrl_rd_rsp_t                       rsp_r;
  tag_entry_t                         rsp_tag;
  logic         [         CODE_W-1:0] rsp_code;
  logic         [         CODE_W-1:0] inject_flip;
  logic                               land_valid_r;
  land_t                              land_r;

  // One control read a cycle from the readers, each on a free tag
  nh_rr_arb #(
      .N(READERS)
  ) u_reader_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (i_want),
      .i_take     (commit),
      .o_grant    (reader_grant),
      .o_grant_idx(unused_reader_idx),
      .o_any      (reader_any)
  );

  nh_find_first #(
      .N(NUM_TAGS)
  ) u_tag_find (
      .i_vec   (tag_free_r),
      .o_found (tag_found),
      .o_idx   (tag_idx),
      .o_onehot(unused_tag_onehot)
  );

  always_comb begin
    chosen = '0;
    for (int reader = 0; reader < READERS; reader++) begin
      chosen |= reader_grant[reader] ? i_req[reader] : '0;
    end
  end
  assign commit   = reader_any && tag_found && (!req_valid_r || i_ctrl_rd_req_ready);

  assign o_grant  = reader_grant;
  assign o_commit = commit;
  assign o_chosen = chosen;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r <= 1'b0;
      req_r <= '0;
    end else begin
      if (commit) begin
        req_valid_r <= 1'b1;
        req_r.addr  <= {chosen.addr, BEAT_BYTES_W'(0)};
        req_r.len   <= 8'(chosen.beats - 1'b1);
        req_r.tag   <= tag_idx;
      end else if (i_ctrl_rd_req_ready) begin
        req_valid_r <= 1'b0;
      end
    end
  end

  // Held low for the whole reset, its first cycle included
  assign o_ctrl_rd_req_valid = i_rst_n && req_valid_r;
  assign o_ctrl_rd_req = req_r;

  // Response lookup and encode, buffer write a cycle later
  assign rsp_tag = tag_r[rsp_r.tag];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_free_r <= '1;
      tag_r <= '0;
    end else begin
      if (rsp_valid_r) begin
        tag_r[rsp_r.tag].entry <= rsp_tag.entry + 1'b1;
        if (rsp_r.last) begin
          tag_free_r[rsp_r.tag] <= 1'b1;
        end
      end
      if (commit) begin
        tag_free_r[tag_idx]  <= 1'b0;
        tag_r[tag_idx].kind  <= chosen.kind;
        tag_r[tag_idx].job   <= chosen.job;
        tag_r[tag_idx].win   <= chosen.win;
        tag_r[tag_idx].entry <= chosen.entry;
        tag_r[tag_idx].pos   <= chosen.pos;
      end
    end
  end

  nh_secded_enc_wide #(
      .DATA_W   (WORD_W),
      .GRANULE_W(GRANULE_W)
  ) u_enc (
      .i_data(rsp_r.data),
      .o_code(rsp_code)
  );

  nh_ecc_inject #(
      .WIDTH(CODE_W)
  ) u_inject (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_arm   (i_ecc_inject.arm[RAM_CSRBUF]),
      .i_double(i_ecc_inject.double),
      .i_bit   (i_ecc_inject.bit_pos),
      .i_we    (rsp_valid_r),
      .o_flip  (inject_flip),
      .o_done  (o_ecc_inject_done)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_valid_r  <= 1'b0;
      land_valid_r <= 1'b0;
    end else begin
      rsp_valid_r  <= i_ctrl_rd_rsp_valid;
      land_valid_r <= rsp_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_ctrl_rd_rsp_valid) begin
      rsp_r <= i_ctrl_rd_rsp;
    end
    if (rsp_valid_r) begin
      land_r.kind  <= rsp_tag.kind;
      land_r.job   <= rsp_tag.job;
      land_r.win   <= rsp_tag.win;
      land_r.entry <= rsp_tag.entry;
      land_r.last  <= rsp_r.last;
      land_r.err   <= rsp_r.err;
      land_r.code  <= rsp_code ^ inject_flip;
    end
  end

  assign o_land_valid = land_valid_r;
  assign o_land = land_r;

  // A failed or timed-out beat ends the job that asked for it. A short-bag
  // beat lands failed instead, and ends the job only when a bag reads it.
  always_comb begin
    o_end = '0;
    o_end.valid = rsp_valid_r && rsp_r.err != RD_OK
        && rsp_tag.kind != KIND_SHORT_INDEX && rsp_tag.kind != KIND_SHORT_WEIGHT;
    o_end.job = rsp_tag.job;
    o_end.reason = (rsp_r.err == RD_TIMEOUT) ? ERR_CSR_TIMEOUT : ERR_CSR_READ;
    o_end.pos = rsp_tag.pos;
  end

  // Job state is read by the checks alone
  logic unused_checks;
  assign unused_checks = ^{i_active, i_eoj, i_eoj_job};

`ifndef SYNTHESIS
  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ctrl_rd_req_valid && !i_ctrl_rd_req_ready |=> o_ctrl_rd_req_valid && $stable(
      o_ctrl_rd_req
  ))
  else $error("nh_csr_reads: control read changed before it was taken");

  a_req_shape :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ctrl_rd_req_valid |-> o_ctrl_rd_req.addr[BEAT_BYTES_W-1:0] == '0
      && o_ctrl_rd_req.len < 8'(BURST_MAX)
      && (int'(o_ctrl_rd_req.addr[11:BEAT_BYTES_W]) + int'(o_ctrl_rd_req.len)) < PAGE_BEATS)
  else $error("nh_csr_reads: control read unaligned, too long or across 4 KiB");

  a_rsp_tag_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ctrl_rd_rsp_valid |-> !tag_free_r[i_ctrl_rd_rsp.tag])
  else $error("nh_csr_reads: response on a tag with no read outstanding");

  a_no_read_after_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) commit |-> i_active[chosen.job])
  else $error("nh_csr_reads: read for a job that is not running");

  // Tags and the job that owns each
  for (genvar tag = 0; tag < NUM_TAGS; tag++) begin : g_tag_checks
    a_tag_owner_active :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !tag_free_r[tag] |-> i_active[tag_r[tag].job])
    else $error("nh_csr_reads: tag %0d held for a job that has ended", tag);

    a_eoj_tag_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_eoj && !tag_free_r[tag] |-> tag_r[tag].job != i_eoj_job)
    else $error("nh_csr_reads: job ended with tag %0d still held", tag);
  end
`endif

endmodule
