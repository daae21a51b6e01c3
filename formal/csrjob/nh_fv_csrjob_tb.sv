// Random jobs for the nh_csr job-end harness. The units cut in the proof run
// here as they are, so the bench answers the control reads from two offsets
// arrays (one well-formed, one with a negative offset at position 5), an
// index array and the bases of delta jobs, fails a read now and then, makes a
// base word uncorrectable now and then, and aborts running jobs.
module nh_fv_csrjob_tb;
  import nh_pkg::*;
  import nh_csr_pkg::*;

  localparam int CYCLES = 100000;
  // The interface asks for a reset of at least 16 cycles
  localparam int RESET_CYCLES = 16;
  localparam logic [ADDR_W-1:0] GOOD_BASE = ADDR_W'(32'h1000_0000);
  localparam logic [ADDR_W-1:0] BAD_BASE = ADDR_W'(32'h2000_0000);
  localparam logic [ADDR_W-1:0] INDEX_BASE = ADDR_W'(32'h3000_0000);
  localparam logic [ADDR_W-1:0] BASES_BASE = ADDR_W'(32'h4000_0000);
  localparam int BAG_ROWS = 2;
  localparam int BAD_POSITION = 5;

  logic                                       clk = 1'b1;
  logic                                       rst_n = 1'b0;
  int                                         cycle = 0;
  int                                         reset_left = RESET_CYCLES;
  logic         [NUM_JOB_SLOTS-1:0]           ctx_load = '0;
  logic         [        BAG_W-1:0]           num_bags = '0;
  logic         [       ADDR_W-1:0]           offsets_addr = '0;
  logic                                       delta = 1'b0;
  logic         [              1:0]           code_w = '0;
  logic         [       ADDR_W-1:0]           bases_addr = '0;
  ecc_inject_t                                ecc_inject = '0;
  logic                                       dispatch_offer = 1'b0;
  dispatch_t                                  dispatch = '0;
  logic                                       abort_valid = 1'b0;
  logic         [   JOB_SLOT_W-1:0]           abort_slot = '0;
  logic                                       req_ready = 1'b0;
  logic                                       rsp_valid = 1'b0;
  ctrl_rd_rsp_t                               rsp = '0;
  logic                                       token_ready = 1'b0;
  logic                                       err_ready = 1'b0;
  int                                         abort_chance = 1;
  int                                         fail_chance = 1;

  // Control reads, answered in order
  logic         [       ADDR_W-1:0]           read_addr  [$];
  logic         [            7:0]             read_len   [$];
  logic         [   CTRL_TAG_W-1:0]           read_tag   [$];
  int                                         beat_index = 0;
  logic                                       req_fire_q = 1'b0;
  ctrl_rd_req_t                               req_q = '0;

  int                                         aborts = 0;
  int                                         late_aborts = 0;
  int                                         read_fails = 0;
  int                                         offset_ends = 0;
  int                                         full_jobs = 0;
  int                                         rejected_jobs = 0;
  int                                         base_read_ends = 0;
  int                                         base_word_ends = 0;
  int                                         delta_jobs = 0;

  always #1 clk = !clk;

  nh_fv_csrjob u_fv (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_ctx_load      (ctx_load),
      .i_num_bags      (num_bags),
      .i_offsets_addr  (offsets_addr),
      .i_indices_addr  (INDEX_BASE),
      .i_delta         (delta),
      .i_code_w        (code_w),
      .i_bases_addr    (bases_addr),
      .i_ecc_inject    (ecc_inject),
      .i_dispatch_offer(dispatch_offer),
      .i_dispatch      (dispatch),
      .i_abort_valid   (abort_valid),
      .i_abort_slot    (abort_slot),
      .i_req_ready     (req_ready),
      .i_rsp_valid     (rsp_valid),
      .i_rsp           (rsp),
      .i_token_ready   (token_ready),
      .i_err_ready     (err_ready)
  );

  function automatic logic chance(input int percent);
    return $urandom_range(0, 99) < percent;
  endfunction

  // One 32-byte beat of memory: int32 offsets 0, 2, 4, ... (one of them
  // negative in the bad array) or small indices
  function automatic logic [CTRL_DATA_W-1:0] memory_beat(input logic [ADDR_W-1:0] addr);
    logic [CTRL_DATA_W-1:0] data;
    for (int lane = 0; lane < LANES_32; lane++) begin
      int word;
      if (addr >= BAD_BASE && addr < INDEX_BASE) begin
        word = int'((addr - BAD_BASE) >> 2) + lane;
        data[lane*32+:32] = (word == BAD_POSITION) ? 32'hFFFF_FFF0 : 32'(BAG_ROWS * word);
      end else if (addr >= GOOD_BASE && addr < BAD_BASE) begin
        word = int'((addr - GOOD_BASE) >> 2) + lane;
        data[lane*32+:32] = 32'(BAG_ROWS * word);
      end else begin
        data[lane*32+:32] = 32'($urandom_range(0, 100));
      end
    end
    return data;
  endfunction

  // Inputs change on the falling edge, so a reset pulse is seen alike by the
  // design and by each assertion's disable condition
  always @(negedge clk) begin
    cycle <= cycle + 1;
    dispatch_offer <= 1'b0;
    abort_valid <= 1'b0;
    ecc_inject <= '0;
    if (cycle % 5000 == 0) begin
      abort_chance <= $urandom_range(0, 4);
      fail_chance  <= $urandom_range(0, 3);
    end
    if (reset_left != 0 || cycle >= CYCLES || $urandom_range(0, 19999) == 0) begin
      reset_left <= (reset_left != 0) ? reset_left - 1 : RESET_CYCLES - 1;
      rst_n <= 1'b0;
      read_addr.delete();
      read_len.delete();
      read_tag.delete();
      beat_index = 0;
      rsp_valid <= 1'b0;
    end else begin
      logic [JOB_SLOT_W-1:0] slot;
      rst_n <= 1'b1;
      ctx_load <= '1;
      num_bags <= chance(10) ? BAG_W'($urandom_range(40, 300)) : BAG_W'($urandom_range(0, 20));
      offsets_addr <= (chance(15) ? BAD_BASE : GOOD_BASE) + ADDR_W'($urandom_range(0, 7) * 4);
      delta <= chance(50);
      code_w <= 2'($urandom_range(0, 2));
      bases_addr <= BASES_BASE + ADDR_W'($urandom_range(0, 255) * 4);
      req_ready <= chance(80);
      token_ready <= chance(80);
      err_ready <= chance(80);

      // nh_qmgr: a job into a slot that is done, some rejected
      slot = JOB_SLOT_W'($urandom);
      if (rst_n && !u_fv.dispatch_valid_r && !u_fv.live_r[slot] && !u_fv.u_dut.active_r[slot]
          && chance(20)) begin
        dispatch_offer <= 1'b1;
        dispatch.slot <= slot;
        dispatch.reject <= chance(10);
        dispatch.reason <= ERR_BAD_FIELD;
      end
      if (chance(abort_chance)) begin
        abort_valid <= 1'b1;
        abort_slot  <= JOB_SLOT_W'($urandom);
      end

      // Control memory
      if (req_fire_q) begin
        read_addr.push_back(req_q.addr);
        read_len.push_back(req_q.len);
        read_tag.push_back(req_q.tag);
      end
      rsp_valid <= 1'b0;

      // Now and then the next base beat lands with two bits flipped
      if (read_addr.size() != 0 && u_fv.u_dut.u_reads.tag_r[read_tag[0]].kind == KIND_BASE
          && chance(fail_chance)) begin
        ecc_inject.arm[RAM_CSRBUF] <= 1'b1;
        ecc_inject.double <= 1'b1;
      end
      if (read_addr.size() != 0 && chance(60)) begin
        rsp_valid <= 1'b1;
        rsp.tag <= read_tag[0];
        rsp.last <= beat_index == int'(read_len[0]);
        rsp.data <= memory_beat(read_addr[0] + ADDR_W'(beat_index * 32));
        rsp.err <= chance(fail_chance) ? RD_SLVERR : RD_OK;
        if (beat_index == int'(read_len[0])) begin
          void'(read_addr.pop_front());
          void'(read_len.pop_front());
          void'(read_tag.pop_front());
          beat_index = 0;
        end else begin
          beat_index++;
        end
      end
    end
  end

  // Handshakes as the clock edge saw them
  always @(posedge clk) begin
    req_fire_q <= rst_n && u_fv.req_valid && req_ready;
    req_q <= u_fv.req;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int job = 0; job < NUM_JOB_SLOTS; job++) begin
        if (u_fv.u_dut.end_set[job]) begin
          unique case (u_fv.u_dut.end_sel[job].reason)
            ERR_ABORTED: begin
              aborts <= aborts + 1;
              if (u_fv.closed_r[job] != '0) begin
                late_aborts <= late_aborts + 1;
              end
            end
            ERR_CSR_READ: read_fails <= read_fails + 1;
            ERR_OFFSET_RANGE: offset_ends <= offset_ends + 1;
            default: ;
          endcase
        end
      end
      if (u_fv.u_dut.eoj && !u_fv.u_dut.ending_r[u_fv.u_dut.eoj_job]
          && u_fv.closed_r[u_fv.u_dut.eoj_job] > 2) begin
        full_jobs <= full_jobs + 1;
      end
      if (u_fv.u_dut.end_req[1].valid && u_fv.u_dut.u_reads.rsp_tag.kind == KIND_BASE
          && u_fv.u_dut.end_set[u_fv.u_dut.end_req[1].job]) begin
        base_read_ends <= base_read_ends + 1;
      end
      if (u_fv.u_dut.end_req[5].valid && u_fv.u_dut.end_set[u_fv.u_dut.end_req[5].job]) begin
        base_word_ends <= base_word_ends + 1;
      end
      if (u_fv.u_dut.eoj && !u_fv.u_dut.ending_r[u_fv.u_dut.eoj_job]
          && u_fv.ctx_r[u_fv.u_dut.eoj_job].delta && u_fv.closed_r[u_fv.u_dut.eoj_job] > 2) begin
        delta_jobs <= delta_jobs + 1;
      end
      if (u_fv.u_dut.eoj && u_fv.rejected_r[u_fv.u_dut.eoj_job]) begin
        rejected_jobs <= rejected_jobs + 1;
      end
    end
  end

  final begin
    if (aborts == 0 || late_aborts == 0 || read_fails == 0 || offset_ends == 0 || full_jobs == 0
        || rejected_jobs == 0 || base_read_ends == 0 || base_word_ends == 0 || delta_jobs == 0)
        begin
      $error(
          "nh_fv_csrjob_tb: a trigger was never hit: %0d aborts, %0d after a close, %0d read failures, %0d offset ends, %0d full jobs, %0d rejected, %0d base read ends, %0d base word ends, %0d delta jobs",
          aborts, late_aborts, read_fails, offset_ends, full_jobs, rejected_jobs, base_read_ends,
          base_word_ends, delta_jobs);
    end else begin
      $display(
          "nh_fv_csrjob_tb: finished %0d cycles, %0d aborts (%0d after a bag closed), %0d failed reads, %0d malformed offsets, %0d jobs run to their end, %0d rejected at dispatch, %0d ended by a base read, %0d by a base word, %0d delta jobs run to their end",
          CYCLES, aborts, late_aborts, read_fails, offset_ends, full_jobs, rejected_jobs,
          base_read_ends, base_word_ends, delta_jobs);
    end
  end

  initial begin
    wait (cycle == CYCLES + RESET_CYCLES);
    $finish;
  end

endmodule
